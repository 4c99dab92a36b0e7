Layout
======

Each unit is synthesized on its own and then placed and routed by the stock OpenROAD flow
scripts on the ASAP7 platform, at 533 MHz (1876 ps). Every block is timed at the slow corner
(WC: SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V, 25 C), after extraction of the
routed wires. A block passes when every net is routed, the router reports no DRC violation,
and neither corner has a negative setup or hold slack.

Running the layout
------------------

You run every block, two at a time, and then the report:

.. code-block:: sh

    make pnr BUILD=build/pnr

You can run one block with ``make pnr-<block>``, for example ``make pnr-mgw_sabm``. The flow
needs ``FLOW_HOME`` to point at OpenROAD-flow-scripts. Each run takes the RTL of the commit in
``PNR_COMMIT`` (default ``HEAD``) with ``git archive``, so changes that are not committed are never
laid out, and the commit is recorded with the block. Each block is run from scratch.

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

A block's folder, ``$(BUILD)/<block>/``, contains the following files.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``block.txt``
     - Block, top, parameters, RTL commit, file list and netlist paths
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

``scripts/pnr_report.py`` prints one line per block with its slacks, unrouted nets, DRC count,
cells and area, and fails on a missing report, section or figure. ``make pnr`` ends with it
over every block of the list, and ``make pnr-report`` runs it alone on the blocks of the build
folder, so a block that has no report fails either way.

Settings
--------

All blocks share ``syn/pnr/config.mk`` and ``syn/pnr/constraints.sdc``. The core is sized for
40% utilization with a placement density of 0.60, and pins may take every routing track
because most units have far more ports than their area would carry. The ingress and the
frame-store banks also place pins on M6 and M7. The RAM banks read the ``fakeram7_64x256``
LEF and Liberty files, with a macro halo of 2 um. Note that the platform characterizes the
macro at the typical corner only, so both corners use the same macro timing.

The clock ``clk`` has a period of 1876 ps. Every input and output has a maximum delay of 30%
of the period (562.8 ps) and a minimum delay of 0. The delays are measured from the clock at
one register of the block that the clock reaches without a clock gate (``-reference_pin``), so
a neighbour is taken to sit on a clock tree like this one at each corner, and an input need
not be held for the whole insertion delay of the tree. A block whose every register sits
behind its own clock gate, such as a demapper slice, measures them from one of its gated
registers instead. In the demapper the registers on the other side of the slice's ports are on
the same clock tree, which clock tree synthesis balances against the gated registers, so the
ideal clock would ask every input to be held for the whole insertion delay of the gated tree.

The resets (``rst_n``, ``presetn``) are synchronous, but until placement each one is a single
unbuffered net to every control register. Their paths are therefore false paths during
synthesis, floorplan and placement, and are timed in full from clock tree synthesis on
(``syn/pnr/time_resets.tcl``). There are no other timing exceptions. The egress is repaired
with a hold margin of 10 ps, as the results below explain.

The hard frame store places its 128 macros with ``syn/pnr/place_fbuf_macros.tcl``. Each of the
16 banks gets a column of eight macros, with the channel macros of the four frame sets in the
lower half and the state macros in the upper half, so that the macros that share a bank's write
data sit one above the other. The columns are placed in pairs, back to back with the pins facing
outward. The channels between the eight pairs, and between the eight rows, are all of one
width, and so are the channels between the outer macros and the core edge. The core is sized
for 20% utilization (1,077 um square), which gives channels of about 60 um beside the columns
and about 78 um beside the rows, because at 40% (761 um) global routing ran short of tracks.
The ingress data (``ch_wr_data``) enters at the bottom edge
(``syn/pnr/place_fbuf_pins.tcl``, run before pin placement), below the channel macros, so that
it runs up the channels between the columns. The block is placed without the timing-driven
passes of global placement, which took 41 minutes at 40%. The macro script stops with an error
if it cannot read the set, bank and store from a macro's name, if two macros would take the
same place, or if a channel would be narrower than 10 um. Hold is repaired after clock tree
synthesis as in the RAM banks.

The write and read networks of the frame store have 49,175 and 127,036 ports. Their cores are
sized for 10% and 3% utilization, so that the die edge has enough pin tracks on M4 to M7 for
them (74,316 places for the 49,175 ports of the write network). Both are placed without the
timing-driven passes of global placement (``GPL_TIMING_DRIVEN``), because each pass repairs
every cell of the block and their paths are short.

The read networks (``mgw_fbuf_rd``, ``mgw_fbuf_rd_hard``) give each bank a sixteenth of the die
edge (``syn/pnr/place_fbuf_rd_pins.tcl``, run before pin placement). Bank b takes the RAM words
of bank b in all four sets and tile b of every output lane and row, and the banks go round the
die in order from the left end of the bottom edge. Without these regions the pin placer spread
the ports of each bank over the whole edge, and the registers of one slice, which sit beside
their ports, ended up a die width apart. The script stops with an error if a bus is missing or
its width is not that of 16 banks. The hard read network's routed results below are from a
run without the regions.

Blocks and sizes
----------------

A unit is laid out whole where it synthesizes to at most 40,000 cells. Larger units are laid
out at a reduced size where they have one, as their sub-units or, where neither is possible,
whole at full size.

The table lists what ``make pnr`` lays out. Cells are those of synthesis, before layout adds
port, hold and repair buffers.

.. list-table::
   :header-rows: 1

   * - Block
     - Top and parameters
     - Synthesized cells
     - Size laid out
   * - ``mgw_regs``
     - ``mgw_regs``, HARD=0
     - 1,465
     - Whole unit
   * - ``mgw_mon``
     - ``mgw_mon``
     - 9,304
     - Whole unit
   * - ``mgw_sched``
     - ``mgw_sched``, HARD=0
     - 3,279
     - Whole unit
   * - ``mgw_sabm``
     - ``mgw_sabm``, HARD=0
     - 39,272
     - Lane sub-unit
   * - ``mgw_bdd``
     - ``mgw_bdd``, HARD=0
     - 3,683
     - Lane sub-unit
   * - ``mgw_lane``
     - ``mgw_lane``, HARD=0
     - 42,970
     - Whole unit, past 40,000 cells
   * - ``mgw_engine``
     - ``mgw_engine``, HARD=0, LANES=4
     - 176,885
     - Whole engine at reduced size (4 of 16 lanes)
   * - ``mgw_ingress``
     - ``mgw_ingress``, HARD=0
     - 112,193
     - Whole unit, past 40,000 cells
   * - ``mgw_egress``
     - ``mgw_egress``, HARD=0
     - 46,737
     - Whole unit, past 40,000 cells
   * - ``mgw_enc``
     - ``mgw_enc``
     - 28,832
     - Whole unit
   * - ``mgw_alloc``
     - ``mgw_alloc``
     - 71
     - Frame-store sub-unit
   * - ``mgw_fbuf_bank``
     - ``mgw_fbuf_bank``, HARD=0
     - 97 and 96 RAM macros
     - Frame-store sub-unit, one frame set (does not finish)
   * - ``mgw_ram_ch``
     - ``mgw_ram_sp``, DEPTH=16, WIDTH=1024
     - 4 RAM macros
     - One channel bank of a frame set, reduced size
   * - ``mgw_ram_st``
     - ``mgw_ram_sp``, DEPTH=16, WIDTH=512
     - 2 RAM macros
     - One state bank of a frame set, reduced size
   * - ``mgw_fbuf_hard``
     - ``mgw_fbuf``, HARD=1
     - 231,198 and 128 RAM macros
     - Whole unit, hard build, the soft frame store's reduced size
   * - ``mgw_fbuf_wr``
     - ``mgw_fbuf_wr``, HARD=0
     - 176,826
     - Frame-store sub-unit, whole, past 40,000 cells
   * - ``mgw_fbuf_rd``
     - ``mgw_fbuf_rd``, HARD=0
     - 371,342
     - Frame-store sub-unit, whole, past 40,000 cells (does not pass)
   * - ``mgw_fbuf_rd_hard``
     - ``mgw_fbuf_rd``, HARD=1
     - 152,779
     - Frame-store sub-unit, whole, hard build, past 40,000 cells
   * - ``mgw_ingress_hard``
     - ``mgw_ingress``, HARD=1
     - 16,428
     - Whole unit, hard build
   * - ``mgw_sabm_hard``
     - ``mgw_sabm``, HARD=1
     - 12,309
     - Lane sub-unit, hard build
   * - ``mgw_bdd_hard``
     - ``mgw_bdd``, HARD=1
     - 2,032
     - Lane sub-unit, hard build
   * - ``mgw_lane_hard``
     - ``mgw_lane``, HARD=1
     - 14,270
     - Whole unit, hard build
   * - ``mgw_engine_hard``
     - ``mgw_engine``, HARD=1, LANES=4
     - 57,683
     - Whole engine at reduced size (4 of 16 lanes), hard build

The engine is laid out at its reduced size of four lanes (``mgw_engine`` with LANES=4), which
synthesizes to 176,885 cells. One lane (``mgw_lane``) is also laid out whole, and its two
halves on their own. The frame store
(``mgw_fbuf``) synthesizes to 565,051 cells, and its read and write networks alone to 382,206
(``mgw_fbuf_rd``) and 182,174 (``mgw_fbuf_wr``), both at the RTL of release 1.0. Their rotators
and transposes are combinational and span every bank, so each network is laid out whole, past
40,000 cells, beside the allocator and the RAM banks. Since commit 184aea2 every slice of 256
bits of a bank word has its own copy of the network's controls (doc/synthesis.rst). Since
commit 4d723d0 each bank also registers its own reset and requests, and the read network
passes its controls down each slice from stage to stage. At that commit the read network
synthesizes to 371,342 cells and the write network to 176,826 for the layout. The banks
contain 96 ``fakeram7_64x256`` macros and have 49,152 ports.
The ingress and egress have no reduced size, because the beat width is a fixed definition in
``mgw_defs.vh``, and their sub-units do not cover them, so both are laid out whole. Note that
``mgw_in_scale`` alone is 77,727 cells.

The hard build differs from the soft build in the ingress, the lane and the frame store. Its
frame store (``mgw_fbuf_hard``) is laid out whole, as the reduced size of the soft frame store.
Its rotators and transposes are those of the soft build, at the full count of 16 banks and four
frame sets, but with one bit plane for the channel and one for the state where the soft build
has four and two. A bank therefore holds one channel macro and one state macro (128 macros in
all, against 384), and the networks span the whole macro array as in the soft build. Its read
network is also laid out alone (``mgw_fbuf_rd_hard``), with the settings of ``mgw_fbuf_rd``.

Results
-------

The table gives the routed figures of every block at 533 MHz, as ``make pnr-<block>`` measured
them and ``scripts/pnr_report.py`` read them. Slack is in ps after extraction of the routed
wires, with the total negative slack in brackets. Cells count every placed cell but fill and
tap cells, and area is the area of those cells.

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
     - +180.5
     - +18.1
     - +477.1
     - +7.4
     - 0
     - 0
     - 2,766
     - 298
     - 62%
     - 376ad1b
     - ``make pnr-mgw_regs``
   * - ``mgw_mon``
     - +678.8
     - +37.7
     - +1006.1
     - +12.5
     - 0
     - 0
     - 10,716
     - 1,449
     - 45%
     - 4d723d0
     - ``make pnr-mgw_mon``
   * - ``mgw_sched``
     - +146.1
     - +12.9
     - +459.2
     - +3.3
     - 0
     - 0
     - 3,999
     - 540
     - 46%
     - 4d723d0
     - ``make pnr-mgw_sched``
   * - ``mgw_sabm``
     - +303.4
     - +15.3
     - +343.9
     - +3.8
     - 0
     - 0
     - 44,009
     - 5,839
     - 44%
     - 91bf478
     - ``make pnr-mgw_sabm``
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
     - 91bf478
     - ``make pnr-mgw_bdd``
   * - ``mgw_lane``
     - +300.3
     - +30.9
     - +334.7
     - +12.3
     - 0
     - 0
     - 47,666
     - 6,274
     - 43%
     - 91bf478
     - ``make pnr-mgw_lane``
   * - ``mgw_engine``
     - +316.0
     - +20.2
     - +338.8
     - +10.1
     - 0
     - 0
     - 195,918
     - 25,561
     - 43%
     - 91bf478
     - ``make pnr-mgw_engine``
   * - ``mgw_ingress``
     - +411.9
     - +12.4
     - +576.6
     - +4.2
     - 0
     - 0
     - 137,967
     - 18,150
     - 46%
     - 4d723d0
     - ``make pnr-mgw_ingress``
   * - ``mgw_egress``
     - +474.0
     - +9.9
     - +614.8
     - +5.6
     - 0
     - 0
     - 58,166
     - 8,100
     - 46%
     - 5704859
     - ``make pnr-mgw_egress``
   * - ``mgw_enc``
     - +348.7
     - +14.6
     - +556.0
     - +5.1
     - 0
     - 0
     - 31,678
     - 4,502
     - 43%
     - 91bf478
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
     - 4632b37
     - ``make pnr-mgw_alloc``
   * - ``mgw_ingress_hard``
     - +385.8
     - +17.7
     - +570.4
     - +5.6
     - 0
     - 0
     - 22,361
     - 3,001
     - 49%
     - 4d723d0
     - ``make pnr-mgw_ingress_hard``
   * - ``mgw_sabm_hard``
     - +315.5
     - +23.1
     - +343.8
     - +7.5
     - 0
     - 0
     - 14,774
     - 2,215
     - 45%
     - 91bf478
     - ``make pnr-mgw_sabm_hard``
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
     - 91bf478
     - ``make pnr-mgw_bdd_hard``
   * - ``mgw_lane_hard``
     - +307.5
     - +24.8
     - +335.2
     - +9.8
     - 0
     - 0
     - 16,504
     - 2,453
     - 44%
     - 91bf478
     - ``make pnr-mgw_lane_hard``
   * - ``mgw_engine_hard``
     - +285.5
     - +31.9
     - +326.0
     - +5.4
     - 0
     - 0
     - 68,103
     - 9,982
     - 45%
     - 91bf478
     - ``make pnr-mgw_engine_hard``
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
     - 9e0adfc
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
     - 9e0adfc
     - ``make pnr-mgw_ram_st``
   * - ``mgw_fbuf_hard``
     - Not routed
     - Not routed
     - Not routed
     - Not routed
     - Not routed
     - Not routed
     - Not known
     - Not known
     - Not known
     - f7a4b9f, 90e6cc8, 4b73663, 4d723d0
     - ``make pnr-mgw_fbuf_hard``
   * - ``mgw_fbuf_wr``
     - -27.5 (-194.6)
     - +46.3
     - +456.2
     - +14.4
     - 0
     - 0
     - 279,153
     - 33,281
     - 14%
     - 4d723d0
     - ``make pnr-mgw_fbuf_wr``
   * - ``mgw_fbuf_rd``
     - Not routed
     - Not routed
     - Not routed
     - Not routed
     - Not routed
     - Not routed
     - Not known
     - Not known
     - 3% before layout
     - 634959a, a989e57, 294373a, 4d723d0
     - ``make pnr-mgw_fbuf_rd``
   * - ``mgw_fbuf_rd_hard``
     - -774.7 (-983,788.2)
     - -5.0 (-51.4)
     - +299.1
     - -8.0 (-244.1)
     - 0
     - 0
     - 276,552
     - 35,868
     - 5%
     - c94b6d5, changed since (4d723d0 not routed)
     - ``make pnr-mgw_fbuf_rd_hard``

Every block in the table but the four frame-store blocks ``mgw_fbuf_hard``, ``mgw_fbuf_wr``,
``mgw_fbuf_rd`` and ``mgw_fbuf_rd_hard`` routes with no unrouted net and no DRC violation, and
meets setup and hold at both corners, so the total negative slack is 0 in each. The write
network routes with no unrouted net and no DRC violation, but misses setup at WC by -27.5 ps on
31 endpoints. The hard read network's row comes from RTL older than 4d723d0 and misses setup at
WC on 5,130 endpoints and hold on 25 (WC) and 92 (BC). Its layout at 4d723d0 met setup and hold
through global routing but did not finish detailed routing. Neither block passes (see Not laid
out). The fast-corner hold
slack is the closest figure in every block that passes, because each input port has a minimum
delay of 0. The egress is repaired with a hold margin of 10 ps
(``HOLD_SLACK_MARGIN``), because without it 15 of its stripe-buffer inputs missed hold at the
fast corner by up to 2.0 ps once the routed wires were extracted.

The synthesis estimate of the lane as a kept module gives the path from ``out_ok_reg`` to the
success flags of ``out_st`` at -36.7 ps. The routed lane and 4-lane engine meet setup on every
path at both corners, so the RTL is laid out unchanged.

The register file, monitor, scheduler and egress, and the ingress and 4-lane engine of both
builds, were laid out again for the six-iteration mode, which also widens the stripe tag from 24
to 25 bits (``make pnr-<block>`` with ``PNR_CORES=3``, at commits 376ad1b and 5704859, whose RTL
is the same). The rows of the register file and egress come from that round, and the monitor,
scheduler and both ingress builds were laid out again later (see below). Every block passed at
the first attempt with the settings above, and no setting was added for the mode. The closest
figure of that round was the fast-corner hold of +1.0 ps in the ingress, from
``s_axis_llr_tdata[2089]`` to an input register of the scaler, against +1.2 ps before the
mode. In that round the worst setup path of the 4-lane engine at WC ran from
``in_valid`` to the enable latch of a lane's first clock gate in both builds, so the wider tag
pipeline did not set its slack. Each routed netlist of the round was proved equal to its RTL
with ``make equiv-routed-<block>`` at the first attempt. The layout time includes synthesis, and
both times are wall-clock times with two blocks running at once.

.. list-table::
   :header-rows: 1

   * - Block
     - Layout (s)
     - Routed cells
     - RTL commit
     - Result (``make equiv-routed-<block>``)
   * - ``mgw_regs``
     - 39
     - 2,766
     - 376ad1b
     - equivalent (2 s)
   * - ``mgw_mon``
     - 50
     - 10,716
     - 5704859
     - equivalent (5 s)
   * - ``mgw_egress``
     - 126
     - 58,166
     - 5704859
     - equivalent (31 s)
   * - ``mgw_ingress``
     - 211
     - 137,594
     - 376ad1b
     - equivalent (81 s)
   * - ``mgw_ingress_hard``
     - 63
     - 22,103
     - 5704859
     - equivalent (5 s)
   * - ``mgw_engine``
     - 230
     - 195,472
     - 5704859
     - equivalent (79 s)
   * - ``mgw_engine_hard``
     - 97
     - 68,716
     - 5704859
     - equivalent (32 s)
   * - ``mgw_sched``
     - 38
     - 4,008
     - 5704859
     - equivalent (4 s)

The 4-lane engine of both builds, the lane and its halves in both builds, the encoder and the
demapper's output stage were laid out again at commit 91bf478, in the same way and with the same
settings. At that commit the engine takes one set of lane controls per lane at its port
(``in_lane``) in place of the control fields of the stripe tag, and the RTL of the other blocks
had changed since their earlier rows. The rows of these ten blocks come from that round. Every
block passed at the first attempt, and each routed netlist was proved equal to its RTL with
``make equiv-routed-<block>`` at the first attempt. The closest figure is the fast-corner hold of
+3.8 ps in ``mgw_sabm``. The soft BDD and the three hard lane blocks give the same figures as at
their earlier commits. The machine was shared with other jobs during this round, so its layout
times are longer than those of the round above.

.. list-table::
   :header-rows: 1

   * - Block
     - Layout (s)
     - Routed cells
     - RTL commit
     - Result (``make equiv-routed-<block>``)
   * - ``mgw_engine``
     - 378
     - 195,918
     - 91bf478
     - equivalent (207 s)
   * - ``mgw_dm_out``
     - 372
     - 141,998
     - 91bf478
     - equivalent (201 s)
   * - ``mgw_engine_hard``
     - 178
     - 68,103
     - 91bf478
     - equivalent (66 s)
   * - ``mgw_lane``
     - 183
     - 47,666
     - 91bf478
     - equivalent (90 s)
   * - ``mgw_sabm``
     - 284
     - 44,009
     - 91bf478
     - equivalent (75 s)
   * - ``mgw_enc``
     - 293
     - 31,678
     - 91bf478
     - equivalent (48 s)
   * - ``mgw_lane_hard``
     - 146
     - 16,504
     - 91bf478
     - equivalent (33 s)
   * - ``mgw_sabm_hard``
     - 139
     - 14,774
     - 91bf478
     - equivalent (26 s)
   * - ``mgw_bdd``
     - 127
     - 4,049
     - 91bf478
     - equivalent (16 s)
   * - ``mgw_bdd_hard``
     - 110
     - 2,355
     - 91bf478
     - equivalent (12 s)

The blocks whose RTL the frame-store rework changed were laid out again at commit 4d723d0, with
``make pnr-<block> BUILD=build/pnr`` and ``PNR_CORES`` of 1 to 4, up to four blocks at once on a
loaded machine. At that commit each bank of the read network registers its own reset and
requests, the write network and the RAM controls reset from a register per bank, the ingress
gives each bank its own stripe copy, and the monitor and scheduler were rewritten without a
change of behaviour. The rows of the monitor, scheduler and both ingress builds come from that
round. Each of these four passed at the first attempt with the settings above, and its routed
netlist was proved equal to its RTL with ``make equiv-routed-<block>``. The monitor gives the
same figures as before, and the closest figure of the scheduler is now its fast-corner hold of
+3.3 ps. The layout time includes synthesis. The frame-store networks and the hard frame
store do not pass, and their runs are described under Not laid out.

.. list-table::
   :header-rows: 1

   * - Block
     - Layout (s)
     - Routed cells
     - RTL commit
     - Result (``make equiv-routed-<block>``)
   * - ``mgw_ingress``
     - 1,542
     - 137,967
     - 4d723d0
     - equivalent (284 s)
   * - ``mgw_ingress_hard``
     - 361
     - 22,361
     - 4d723d0
     - equivalent (40 s)
   * - ``mgw_mon``
     - 126
     - 10,716
     - 4d723d0
     - equivalent (25 s)
   * - ``mgw_sched``
     - 127
     - 3,999
     - 4d723d0
     - equivalent (16 s)

The two RAM banks place their macros in two columns back to back with the pins facing outward
(``syn/pnr/place_macros.tcl``), because the flow's macro placer put them against the die edge
and left a channel of 4 to 5 um that could not carry the 1,029 (state) and 2,023 (channel) nets
that cross it. Their hold is repaired after clock tree synthesis with a larger buffer allowance
(``syn/pnr/repair_hold.tcl``), because a macro input must be held for 50 ps after the clock
and a port with a minimum delay of 0 gives about 17 ps.

Demapper
--------

The demapper is laid out as five blocks at 533 MHz, with the settings and constraints of the
decoder's blocks. Its input stage, output stage and register file are laid out whole. The
demapper holds its 96 symbol units in 24 slices of 4, each slice with its own table copy and
clock gate, and one slice is laid out whole in each build.

.. list-table::
   :header-rows: 1

   * - Block
     - Top and parameters
     - Synthesized cells
     - Size laid out
   * - ``mgw_dm_in``
     - ``mgw_dm_in``
     - 96,454
     - Whole unit
   * - ``mgw_dm_out``
     - ``mgw_dm_out``, HARD=0
     - 117,940
     - Whole unit
   * - ``mgw_dm_regs``
     - ``mgw_dm_regs``, HARD=0
     - 31,187
     - Whole unit
   * - ``mgw_dm_slice4``
     - ``mgw_dm_slice``, HARD=0, UNITS=4
     - 123,516
     - One slice of 4 units, with its table copy and clock gate
   * - ``mgw_dm_slice4_hard``
     - ``mgw_dm_slice``, HARD=1, UNITS=4
     - 108,427
     - One slice of 4 units, with its table copy and clock gate, hard build

The input and output stages place their pins on M4 to M7, as the ingress does, because each
has over 6,500 ports. Every register of a slice sits behind the slice's clock gate, so its port
delays are measured from one of its gated registers (see Settings). While they were measured
from the ideal clock, hold repair had to hold every input of the slice for the whole insertion
delay of the gated tree. The slice of commit d82b811 then failed hold at 3,804 endpoints after
clock tree synthesis (worst -349.3 ps, at the sign registers of the units' first stage), and
27,570 hold buffers filled the rows. With the gated reference the slice of commit ef963aa had
445 endpoints to repair after clock tree synthesis, which took 1,057 hold buffers.

The table gives the routed figures, as ``make pnr-<block>`` measured them and
``scripts/pnr_report.py`` read them, in the form of the table above. Every
block routes with no unrouted net and no DRC violation and meets setup and
hold at both corners, so the total negative slack is 0 in each.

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
     - +500.5
     - +13.3
     - +625.4
     - +4.2
     - 0
     - 0
     - 116,163
     - 15,638
     - 44%
     - d4a9727
     - ``make pnr-mgw_dm_in``
   * - ``mgw_dm_out``
     - +169.1
     - +14.3
     - +461.8
     - +5.4
     - 0
     - 0
     - 141,998
     - 17,625
     - 45%
     - 91bf478
     - ``make pnr-mgw_dm_out``
   * - ``mgw_dm_regs``
     - +132.4
     - +43.0
     - +442.3
     - +15.9
     - 0
     - 0
     - 36,557
     - 4,792
     - 45%
     - 8d7567e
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
     - 8d7567e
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
     - 8d7567e
     - ``make pnr-mgw_dm_slice4_hard``

The output stage was laid out again at commit 91bf478 with the decoder's blocks, and its row and
proof are given under Results. Its layouts of commits d82b811 and 2663f02 also passed, with
+10.4 ps and +14.6 ps of BC hold. The input stage was laid out again at commit d4a9727, whose input-stage RTL is that of commit
8e52937, the final round of the gearbox's timing changes (doc/synthesis.rst). It took 576 s with
synthesis on two threads, on an otherwise busy machine. Its layouts of commits d82b811 and
221a281 also passed, with +7.9 ps and +6.8 ps of BC hold. The register file's row is of commit 8d7567e. Its RTL changed after it in one line, the
table-ready rule at ``presetn`` (commit 6a07045), and has not been laid out since. Before that,
its RTL had not changed since commit 9b2d762, whose layout, run with ``mgw_dm_energy.v`` added
to that commit's file lists, gave the same figures.

Both slices were laid out from commit 8d7567e, whose slice RTL is that of commit fd31daf.
Hold repair after clock tree synthesis inserted 2,645 buffers at 1,698 endpoints of the soft
slice and 2,894 at 969 endpoints of the hard slice. With the same constraints the slice RTL
of commit 2d72a18 also passed in both builds (layouts of commits ef963aa and 488a1fd), with
+230.0 ps WC setup and +10.0 ps BC hold in the soft build and +188.3 ps and +6.9 ps in the
hard build.

The routed netlists were proved equal to their RTL with
``make equiv-routed-<block>``.

.. list-table::
   :header-rows: 1

   * - Block
     - Routed cells
     - RTL commit
     - Result
   * - ``mgw_dm_in``
     - 116,163
     - d4a9727
     - equivalent (101 s)
   * - ``mgw_dm_in``
     - 77,194
     - d82b811
     - equivalent (105 s)
   * - ``mgw_dm_in``
     - 77,785
     - 221a281
     - equivalent (469 s)
   * - ``mgw_dm_out``
     - 102,843
     - d82b811
     - equivalent (96 s)
   * - ``mgw_dm_out``
     - 116,710
     - 2663f02
     - equivalent (294 s)
   * - ``mgw_dm_regs``
     - 36,903
     - 221a281
     - no answer in either of two runs: 3,600 s on one thread left 640
       compare points of the energy registers undecided, and 1,000 s on
       three threads left 556
   * - ``mgw_dm_regs``
     - 36,557
     - 9b2d762
     - equivalent (29 s)
   * - ``mgw_dm_regs``
     - 36,557
     - 8d7567e
     - equivalent (65 s)
   * - ``mgw_dm_slice4``
     - 136,372
     - 8d7567e
     - equivalent (189 s)
   * - ``mgw_dm_slice4_hard``
     - 119,382
     - 8d7567e
     - equivalent (240 s)

In the register file of commit 221a281 each energy register took the squares of
the applied magnitudes within its own cone. Since commit 46330f3 the squares are
registered as a commit is applied, and since commit 9b2d762 the selection and
sums of the energies sit in a module of their own (``mgw_dm_energy``). The
routed register file was then proved equal at the first attempt. Which of the
two changes made the proof decide was not tested.

Not laid out
------------

The following blocks do not pass, or have not been laid out:

* The frame-store banks of a whole frame set (``mgw_fbuf_bank``). Their run was stopped in
  global placement after 28 minutes, because all 49,152 RAM data nets of the block end at ports
  on the die edge and cross the macro array. ``make pnr`` fails on this block. One channel bank
  and one state bank, the units that a frame set repeats 16 times, pass at reduced size
  (``mgw_ram_ch``, ``mgw_ram_st``).
* The hard-build frame store (``mgw_fbuf_hard``) does not finish in any of its four runs of
  ``make pnr-mgw_fbuf_hard``. The frame-store RTL is the same in the first two.

  The first run, at 40% utilization with timing-driven placement (RTL of f7a4b9f), stopped in
  global routing with congestion 78 minutes after the start of layout, of which global
  placement took 41 and global routing 19. After clock tree synthesis the repair reported a
  setup slack of +243.6 ps and a hold slack of +12.2 ps, with 12,059 hold buffers. Global
  routing ended with 4,575 gcell edges short of tracks at a use of 38% to 48% of each layer,
  most of them in the bands between the die edge and the nearest row of macros, where the
  ingress data (``ch_wr_data``) enters the array.

  The second run, with the settings above (RTL of 90e6cc8), placed in 12 minutes. After clock
  tree synthesis the setup slack at WC was -1820.6 ps, from ``u_rd.rotate_valid_reg`` to
  ``u_rd.out_st_reg[3890]``, because that register enables all 8,192 output registers of the
  read network and its net crosses the die of 1,081 um through a chain of buffers. Global
  routing still had about 700 gcell edges short of tracks after its 30 extra iterations, and the
  run was stopped there, 45 minutes after its start.

  The third run (RTL of 4b73663, whose frame-store files are those of 184aea2, with a copy of
  every network control per slice) used the macro channels and ingress pin region described
  under Settings. The die was 1,080 um square, with channels of 59.5 um beside the columns and
  77.9 um beside the rows, and placement took 36 minutes on a loaded machine. After placement
  the worst setup slack at WC was -461.39 ps. The repair after clock tree synthesis started from
  -1211.9 ps with 1,488 failing endpoints and ended at -549.4 ps with 258, its worst endpoint
  throughout being a stripe copy of the read network
  (``u_rd.g_bank[8].g_ch[0].select_stripe_copy_reg[2]``). That copy, like every select-stage
  copy, loads from the one register ``u_rd.ram_tag_reg``, whose net crosses the die, and its
  worst path at the end ran from ``rst_n``. Hold was repaired to +12.4 ps with 17,671 buffers. The run then stopped,
  44 minutes after its start, because the disk was full when it wrote the clock tree's
  database, so global routing, where the first two runs ran short of tracks, was not reached.

  The fourth run (RTL of 4d723d0, where every bank registers its own reset for the RAM controls
  and the read network takes its first-stage controls from ``rd_next_valid`` and
  ``rd_next_tag``) used the settings of the third. Placement took 45 minutes on a loaded
  machine. After placement the worst setup slack at WC was -1289.0 ps, from the port
  ``rd_next_tag[2]`` through the engine address logic to the RAM address register
  ``g_set[2].g_bank[8].st_addr_reg[3]``. The repair after clock tree synthesis started from
  -2930.7 ps with 832 failing endpoints and ended at -1507.1 ps with 682, the worst endpoint
  being the RAM enable ``g_set[3].g_bank[14].ch_en_reg``. The run was stopped in the hold
  repair, 55 minutes after its start, to leave memory to the read networks. The read network
  no longer sets the worst path. The control registers of all 128 macros load in one cycle from
  the request ports (``ch_wr_valid``, ``ch_wr_set``, ``rd_next_valid``, ``rd_next_tag``,
  ``eg_rd_valid``) through the decode of the set, the address logic and the mask with
  ``rst_n``, and each sits at its macro across the 1,080 um die. No layout setting shortens
  these paths. The RTL would have to register each request in every bank and decode
  the set and address there, which delays the RAM access by a cycle unless the requests are
  made a cycle earlier.
* The frame-store read network (``mgw_fbuf_rd``) does not pass in any of its four runs of
  ``make pnr-mgw_fbuf_rd``. None of them finished.

  The first run (RTL of 634959a, the RTL of release 1.0) placed in 10 minutes, and clock tree
  synthesis with its repair took 14. After clock tree synthesis the worst setup slack at WC was
  -2465.85 ps, from ``ram_valid_reg`` to ``select_ch_reg[5]``, because that one register enabled
  all 16,384 select registers of the channel data and its net crossed a die of about 1.26 mm.
  Global routing finished with every gcell edge within its free tracks, and the worst setup
  slack after it was -1468.8 ps on the same path (peak memory 16.9 GB). The run was stopped in
  detailed routing, 51 minutes after the start of layout, because it could not meet setup.

  The second run (RTL of a989e57, whose frame-store files are those of 184aea2) has a copy of
  every control per slice of 256 bits, so no register drives more than 768 loads. The die is
  1,383 um square, and placement took 23 minutes. After placement the worst setup slack at WC
  was -5415.66 ps, from ``g_bank[11].g_st[0].ram_set_copy_reg[0]`` to
  ``g_bank[11].g_st[0].select_reg[169]``. The repair after clock tree synthesis started from
  -5439.8 ps with 63,837 failing endpoints and reached -2779.6 ps after eight passes. The run was
  stopped there, 30 minutes after the start of layout. The pin placer had spread the ports of
  each bank over the whole die edge, and each register is placed beside its own ports, so the
  256 registers that one copy drives lay up to a die width apart.

  The third run (RTL of 294373a, frame-store files of 184aea2) added the pin regions per bank.
  Placement took 56 minutes on a loaded machine. After placement the worst setup slack at WC
  was -2523.80 ps on the same kind of path (``g_bank[15].g_st[0].ram_set_copy_reg[0]`` to
  ``select_reg[131]``). The repair after clock tree synthesis started from -2628.97 ps with
  15,935 failing endpoints and ended at -1085.07 ps with 25,200, the worst endpoints being the
  first-stage copies (``ram_valid_copy_reg``, ``ram_set_copy_reg``), which load from the ports
  ``rd_valid`` and ``rd_tag`` and from ``rst_n`` across the die. The run was stopped at the hold
  repair, 73 minutes after the start of layout, because it could not finish in the time left.
  Every request and reset enters at a port with 30% of the period as input delay and must reach
  all 16 banks in one cycle. The changes still to make are copies that pass the controls down
  their own slice from stage to stage, first-stage copies taken a cycle earlier from the
  request that already addresses the RAMs (``rd_next_valid``, ``rd_next_tag``), and a reset
  registered per bank.

  The fourth run (RTL of 4d723d0) has these changes, with the settings of the third. The core
  is 1,372 um square, and placement took 68 minutes on a loaded machine. After placement the worst
  setup slack at WC was -619.28 ps, from the output register
  ``g_bank[0].g_st[0].u_slice.out_reg[111]`` to its port ``eng_in_st[1551]`` through 34 slew
  buffers, and the worst path between registers was -507.78 ps, from
  ``g_bank[4].g_st[1].u_slice.ram_set_copy_reg[0]`` to ``select_reg[150]`` of the same slice.
  Neither worst path starts at a request port or at ``rst_n``, as those of the third run did.
  Clock tree synthesis built a tree of 26 levels for the 84,220 registers. The repair after it
  started from -643.1 ps with 16,792 failing endpoints (worst ``eng_in_st[1551]``) and stood at
  -867.0 ps with 36,304 after its third pass, when the run was stopped, 82 minutes after its
  start, because the repair had grown to 16 GB beside the hard read network's detailed routing.
  The worst paths now cross the die as data. An output register takes its lanes from the
  transpose of all 16 banks and drives a port in its own bank's stretch of the edge, so it is
  placed between the two, and the select registers of a slice lie between its RAM ports and the
  rotator. Both rotator and transpose are combinational across the die, so the RTL would need a
  register stage at the far side of each crossing, for example a second output register beside
  the port.
* The hard build's read network (``mgw_fbuf_rd_hard``) does not pass. At RTL of c94b6d5, whose
  frame-store files are those of 184aea2, it routes with no unrouted net and no DRC violation on a
  die of 885 um (``make pnr-mgw_fbuf_rd_hard``, 22 minutes with synthesis), but misses setup at WC
  by -774.7 ps and hold by -5.0 ps (WC) and -8.0 ps (BC). The worst setup path runs from
  ``g_bank[14].eg_ram_valid_copy_reg`` to ``g_bank[14].eg_select_h_reg[149]``, an enable of 256
  registers that were placed beside the state ports of bank 14 in four sets, which the pin placer
  had spread over the die edge. After clock tree synthesis the worst path ran from ``rst_n`` to a
  column copy, at -749.4 ps. This run was made without the pin regions per bank. A second run with
  them (``BUILD=build/pnr2``) was -602.17 ps after placement (against -2716.07 ps) and -871.5 ps
  after the repair after clock tree synthesis, with 199 failing endpoints (against 2,497), the
  worst from ``rst_n`` to an egress set copy. Hold was repaired to +5.5 ps. Global routing still
  had about 50 gcell edges short of tracks after 30 passes, and the run was stopped there for
  time, 30 minutes after its start.

  A third run at RTL of 4d723d0, with the pin regions, meets setup and hold through global routing
  but was stopped in detailed routing. After placement the worst setup slack at WC was -694.76 ps,
  from the port ``eg_rd_set[1]`` to ``g_bank[0].eg_bank_set_reg[1]`` through 18 slew buffers, a
  request that must reach the bank registers all round the core of 879 um. The repair after clock
  tree synthesis started from -715.5 ps on 31 endpoints and met setup at +171.1 ps, and hold was
  repaired from -22.7 ps to +5.4 ps with 22,825 buffers. Global routing took 36 minutes, from
  144,450 gcell edges short of tracks at the first route to none, after its extra iterations and
  after it dropped the wide-wire rule of four clock nets. The most crowded places are at the
  centre of the die and on its right edge, and 6.5% of the die asks for more than detailed routing
  can fill. The repair after global routing started from -191.3 ps on 274 endpoints and ended at
  +99.9 ps for setup and +0.5 ps for hold, with 4,934 more hold buffers, and the timing after
  global routing was +72.1 ps at WC. The incremental route after the repair left 93 gcell edges
  short of tracks for detailed routing, near the left edge and the centre. The first pass of
  detailed routing had run for over 30 minutes when the run was stopped for time, 126 minutes
  after its start, so its routed figures are not known.
* The write network (``mgw_fbuf_wr``, RTL of 4d723d0) routes with no unrouted net and no DRC
  violation on a core of 490 um (``make pnr-mgw_fbuf_wr``, 32 minutes with synthesis), but
  misses setup at WC by -27.5 ps on 31 endpoints. The worst path runs from the stripe amount
  port ``ch_wr_stripe[15]`` (bank 3) through a chain of 18 buffers with up to 27 loads each,
  to one mux of the ingress rotator and ``ch_data_reg[3554]``. After clock tree synthesis
  the repair had left -102.2 ps on 721 endpoints of this kind. Each bit of a bank's amount
  selects the 1,024 muxes of one rotator level in that bank position, and the muxes of the
  earlier levels feed other bank positions as well, so the loads of one amount lie across the
  die and the net starts at a port with 30% of the period as input delay. A second run with a
  sixteenth of the die edge per bank for the write words and stripe amounts (as in the read
  network) was worse, -475.6 ps on 9,917 endpoints after clock tree synthesis, from
  ``ch_wr_stripe[6]`` to ``ch_data_reg[1609]``, and was stopped there. The regions were taken
  out again. The RTL would have to register the stripe amount in the write network, one copy
  for each level and slice of the rotator, which takes the ingress write a cycle later.
* The soft frame store as a whole.
* The full-size top level.

The routed netlists are proved equal to their RTL by ``make equiv-routed-<block>``, and
doc/verification.rst (Gate level and equivalence) gives the results.
