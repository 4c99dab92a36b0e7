Synthesis
=========

The decoder is synthesized to the ASAP7 standard cells of the OpenROAD flow
platform and timed at the slow corner (SS, 0.63 V, 100 C) against the 533 MHz
clock, a period of 1876 ps. Every frame-store array of 4,096 bits or more is
mapped to ``fakeram7_64x256`` macros, so the frame stores of both builds are
in macros (384 in the soft build, 128 in the hard build). The netlist is
flat, and every register keeps the polarity of its RTL source so that an
equivalence check can pair them.

Running synthesis
-----------------

You run synthesis from the repository root:

.. code-block:: sh

   make synth        # all four runs below, one after the other
   make synth-soft   # soft build, mgw_top with HARD=0
   make synth-hard   # hard build, mgw_top with HARD=1

``make synth`` also synthesizes the whole demapper in both builds
(``make synth-demap`` and ``make synth-demap-hard``, see Demapper below). It
runs every one of the four even when one fails, and ends with a line such as
``synth: 4 passed, 0 failed``. Every target needs the ASAP7 platform of
OpenROAD-flow-scripts. It is found through ``FLOW_HOME``, or you can give its
folder as ``PLATFORM_DIR``. Each run prints its progress and leaves its
results in ``build/synth-soft/``, ``build/synth-hard/``,
``build/synth-demap-soft/`` or ``build/synth-demap-hard/``, which are not
under version control. The tools behind
each step are listed in ``tools/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``mgw_top.v``
     - Gate netlist
   * - ``results.txt``
     - Cells, registers, area, worst and total negative slack
   * - ``slack.txt``
     - Worst and total negative slack of the netlist and the number of
       failing endpoints, which the target judges
   * - ``cells.txt``, ``area.txt``
     - Cell usage and total area
   * - ``wns.txt``, ``tns.txt``
     - Worst and total negative slack of the netlist
   * - ``paths.txt``
     - The worst path to each of the worst endpoints, in full
   * - ``violators.txt``
     - Every failing endpoint with its slack and startpoint
   * - ``estimate.txt``
     - Timing with the buffers, wires and clock tree that layout will add
   * - ``drv.txt``
     - Slew, capacitance and fan-out violations
   * - ``memories.txt``, ``registers.txt``
     - Arrays built from flip-flops, and the cell of every register bit
   * - ``fanout.txt``
     - Every register output with ``SYNTH_FANOUT_MIN`` or more loads,
       counted through buffers and inverters, most loads first
   * - ``synth.log``
     - The messages of the run

The following variables change a run.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Variable
     - Default
     - Meaning
   * - ``PLATFORM_DIR``
     - ``$FLOW_HOME/platforms/asap7``
     - Platform with the Liberty and LEF files
   * - ``SYNTH_PERIOD``
     - 1876
     - Clock period in ps, which also sets the port budgets
   * - ``SYNTH_VT``
     - ``RVT``
     - Threshold flavour of the standard cells
   * - ``SYNTH_THREADS``
     - 6
     - Threads of the run
   * - ``SYNTH_PATHS``
     - 10
     - Endpoints written to ``paths.txt``
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4096
     - Largest array that may be built from flip-flops
   * - ``SYNTH_FANOUT_MIN``
     - 500
     - Fewest loads of a register listed in ``fanout.txt``
   * - ``SYNTH_LIST``, ``SYNTH_TOP``
     - ``rtl/<build>.f``, ``mgw_top``
     - Another file list or top module of ``make synth-soft`` or
       ``make synth-hard``, for example to time one unit

The cells are the RVT libraries of the platform's slow corner with the
platform's own don't-use list (the ``x1p`` and ``xp`` sizes, scan flip-flops
and integrated clock gates). The macro Liberty is read last, because the
first library sets the time unit. Note that the platform characterizes the
macro at the typical corner only.

To see the margin of the design, you also synthesize both builds at 95% of
the period, 1782 ps, where the port budgets become 534.6 ps:

.. code-block:: sh

   make synth-soft SYNTH_PERIOD=1782 SYNTH_PATHS=5000
   make synth-hard SYNTH_PERIOD=1782 SYNTH_PATHS=3000

A run of the soft build takes 1 to 3 minutes on six threads and 4.2 GB of
memory, and one of the hard build under a minute to about a minute and 2 GB,
as the runs of the table below gave. Both vary with the load of the machine.

Constraints
-----------

``syn/constraints.sdc`` creates ``clk`` on port ``clk`` with the period that
make passes to it in ``CLOCK_PERIOD``, which is ``SYNTH_PERIOD``. When the
file is read without make, the period is 1876 ps. Every other input and every
output has a maximum delay of 30% of the period (562.8 ps at 1876 ps) and a
minimum delay of 0. ``rst_n`` and ``presetn`` are timed as ordinary data
inputs, because both resets are synchronous. There are no false paths or
multicycle paths.

Reading the results
-------------------

Each run gives two slack figures. The estimate counts the buffer trees,
wires, clock tree and port buffers that layout will add, and it is the figure
that synthesis optimizes for. The netlist figures time the netlist as
written, with an ideal clock, wire loads by fan-out and no buffers on nets of
moderate fan-out. The slew and capacitance violations of ``drv.txt`` are on
the same unbuffered nets, and the repair step of layout removes them.

Synthesis builds a path only as fast as the clock needs and spends the rest
on area, for example on ripple-carry adders where they fit. The estimate
therefore stays a few picoseconds above zero whatever the depth of the
logic, and a path near the top of ``estimate.txt`` is not necessarily
deep. The run at 1782 ps is the one that shows margin.

Netlist slacks behind a register with many loads move by tens of
picoseconds from one run to the next, because synthesis leaves the buffer
trees of those nets to layout. A register copy therefore stays in the RTL
even where one run met without it.

A run passes when no endpoint of the netlist has a negative slack. The
target reads the worst slack from ``slack.txt`` and prints it with the total
negative slack and the number of failing endpoints. It fails on a negative
worst slack, and also when the file is missing, lacks a figure, holds a line
it cannot parse, or gives figures that contradict each other. A failed run
prints a line such as the soft build's at 1782 ps on the RTL of commit
24e2edf::

   FAIL synth-soft (worst netlist slack -5.4600 ps, 27 failing endpoints)

The netlist and the other reports are still written, so you can read the
failing paths in ``violators.txt`` and ``paths.txt``. The rule holds at both
periods.

Results
-------

Both builds are synthesized in full at both periods on the RTL of commit
d23a794, the runs at 1876 ps by ``make synth`` and those at 1782 ps one by
one with ``SYNTH_PATHS`` of 5000 (soft) and 3000 (hard), so that every unit
appears in ``paths.txt``. The run times are those that the synthesis log
gives. The runs at 1782 ps had two threads and the others six. Plain
``make synth`` was run again on a clean clone of commit ad435bb, whose RTL
differs from that of d23a794 only in two comments, and gave the same cells,
registers and slacks at 1876 ps in 64 s (soft) and 29 s (hard) with little
else running. The runs at 1782 ps were not repeated.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - Soft, 1876 ps
     - Hard, 1876 ps
     - Soft, 1782 ps
     - Hard, 1782 ps
   * - Commit
     - d23a794
     - d23a794
     - d23a794
     - d23a794
   * - Cells
     - 1,507,924
     - 649,627
     - 1,500,274
     - 649,830
   * - Registers
     - 319,970
     - 173,203
     - 319,970
     - 173,203
   * - Worst slack, estimate (ps)
     - +1.6
     - +11.8
     - +2.3
     - +1.8
   * - Worst slack, netlist (ps)
     - +33.7
     - +83.0
     - +29.0
     - +72.6
   * - Failing endpoints, netlist
     - 0
     - 0
     - 0
     - 0
   * - Run time
     - 169 s
     - 71 s
     - 261 s
     - 126 s
   * - Make target
     - ``make synth-soft``
     - ``make synth-hard``
     - ``make synth-soft SYNTH_PERIOD=1782 SYNTH_PATHS=5000``
     - ``make synth-hard SYNTH_PERIOD=1782 SYNTH_PATHS=3000``

Both builds meet both periods. The worst netlist path of the soft build at
1876 ps runs from the register file's pending commit (``u_regs.pending_reg``)
to the ingress frame configuration (``u_ingress.frame_cfg_reg``) through its
load enable. The other three worst netlist paths run from ``paddr`` to
``prdata`` through the register file's read select. The estimate's worst
path is the same in every run, from an egress row's buffer select
(``g_row[n].select_reg``) to its row-check flags (``stripe_flags_reg[n]``)
through the select of the row's 256 multiplexers.

The soft build missed 1782 ps by -5.5 ps at 27 bits of the ingress frame
configuration on the RTL of commit 24e2edf, on the path from the pending
commit that is now its worst at 1876 ps. The RTL of that path has not
changed since. Synthesis leaves the configuration's load enable as
unbuffered nets of many loads, so the netlist slack of this path moves by
tens of picoseconds from run to run.

Timing structure
----------------

Several paths are split in the RTL for timing. Each split is described here,
because a later edit that merges it again will show up only in a full-size
run.

Frame store
~~~~~~~~~~~

The frame store is built as 16 bank columns (``mgw_fbuf_col``) and 16 lane
ends (``mgw_fbuf_lane``), which meet only through registered crossings. Every
request is presented two cycles ahead of its RAM access, and each column
registers its own copy of every request and of ``rst_n``, so that no control
net crosses the die and reaches a RAM in the same cycle. The copies are
marked ``(* keep *)``, because merged copies would put one net back across
all 16 columns. Each lane end likewise registers its own copy of the read
controls and of ``rst_n``, and takes the write-back stripe from ``eng_out_tag_early``, one
cycle ahead of ``eng_out_tag``, into a register of its own.

The rotation into codeword order happens at the user end of each crossing.
Ingress rotates each row into bank order as it enters its staging registers,
and egress registers the rows it reads before it rotates them back, so no
rotator sits on a wire that crosses the die.

Scheduler and egress
~~~~~~~~~~~~~~~~~~~~

The scheduler takes its slot edge and next channel from registers loaded a
cycle ahead from the counter (``slot_edge_reg``, ``next_chan_reg``), and each
channel's due flag is registered a cycle ahead from the counter and its stamp
(``due_ahead_reg``). It decides the early stop from the lanes' success and
changed flags, which each lane gives one cycle ahead of its output register.

The staircase sequencer plans a step's first slot on record indices held in
registers (``go_index_reg``, ``go_pair_index_reg``), because that slot is
planned in the cycle of the step's go. It writes a slot's decode count and
forced flag in the cycle after the plan, from registered copies of the
decision and the record (``tally_run_reg``, ``tally_index_reg``), and
restarts its slot sums from the scheduler's registered first-stripe flag
(``count_first_reg``) rather than from a compare of the returned tag.

The egress queue stores every offered record in its tail slot, and only the
push marks the slot valid, so the launch decision does not enable the record
bits. The next output beat is a kept net (``out_next``), so that
``m_axis_info_tready`` reaches the output registers through their enable
multiplexer alone.

Ingress
~~~~~~~

The ingress scaler takes two stages. The first selects the three shifted
copies of ``|x|``, adds them with the rounding constant and registers the
three magnitude bits, the overflow and the sign of every LLR. The second
saturates the magnitude and writes it to the staging register. The scale
shifts are copied for every 16 LLRs, and the slot enables of the staging
register for each of 16 slices of the beat. The sum adds only the parts
below the saturation limit. The events of a cycle are registered and summed
in the next cycle, so the held-frame count of the six-iteration mode comes
from registers alone. Only the commit take and the monitor events are gated
by ``rst_n``, because every other register behind these decisions is reset at
that edge anyway.

Lane and encoder
~~~~~~~~~~~~~~~~

The flag that an input bit differs from its stored decision is reduced to 16
groups in stage 1 of the lane and finished on the way to stage 2. The changed
report of the choice stage is taken from the flip positions of attempt A
instead of an OR over the 256 flips. A retry that is taken always flips a
bit, so it counts as a change without a check, and the lane checker asserts
that the changed report equals an input change or any flip.

The encoder moves its coded rows, column states and output beat in 16 groups
of 16 columns. Each group takes its load enables from its own copies of the
three stage flags, and the next state of each column and the two output rows
are kept nets, so that the output ready reaches every register through its
enable multiplexer alone.

The staircase encoder decides every access to its block store from registers.
It predicts the beat that enters its pipeline next from the hold, fill and
block state, reads that beat's tile column ahead, and keeps the tiles in its
gather register until the column's last beat has taken them. It reads the
column again only while the beat before it stalls, and a tile-row write waits
only for a read. The input valid, the output ready and ``rst_n`` therefore
reach the pipeline's load enables, not the macro enables and addresses.

Timed as a kept module, the soft lane misses its estimate by about 37 ps from
``out_ok_reg`` to the success flags of ``out_st``, because synthesis requires
those outputs 94 ps after the clock. The flat netlists do not show the path,
and the routed lane and 4-lane engine of commit 91bf478 met setup on it (WC
+300.3 ps and +316.0 ps).

Clock gates
-----------

Each ``mgw_clock_gate`` becomes a low-transparent latch (``DLLx1``) and an
``AND2x2`` on the clock, because the integrated clock gates are on the
don't-use list. The soft build has 12 gates a lane (192 latches) and the hard
build 10 a lane (160 latches). A gated clock drives up to 277 flip-flops from
its AND gate, so the clock tree must be built behind it.

Register fan-out
----------------

Every run writes ``fanout.txt``, which counts the loads of each register
output through buffers and inverters. A register with more than about 1,000
loads puts one net across a large part of the die, so it is copied beside its
loads, or its loads are taken away where they only saved power. You should
check the file after any change to a control path.

The registers over 1,000 loads in the runs at 1876 ps (``make synth-soft``
and ``make synth-hard`` at commit d23a794) are listed below. Each drives loads
inside one block that is laid out on its own and meets timing there
(``layout.rst``), so none of the nets crosses the die.

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - Registers
     - Loads, soft (hard)
     - Loads and reason
   * - ``rotate_amount_reg`` of each lane end, 3 bits
     - 3,072 to 4,608 (1,024 to 1,536)
     - One level of the read rotators of the lane end's 16 words
   * - ``in_valid_reg`` and ``rotate_valid_reg`` of each lane end
     - 1,573 to 3,073 (1,025 to 1,040)
     - Load enables of the lane end's crossing and output registers
   * - ``wb_amount_reg`` of each lane end, 3 bits
     - 1,019 to 1,536 (under 1,000)
     - One level of the write-back rotator
   * - ``out_lane_reg`` of each lane end, weight and threshold bits
     - 1,261 to 1,536 (under 1,000)
     - The lane's scaled reliabilities and marks of 256 positions
   * - ``data_valid_reg`` of each bank column
     - 1,551 to 1,578 (under 1,000)
     - Load enable of the column's output registers
   * - ``u_mon.u_counters.snap_take_reg``
     - 1,176 (1,176)
     - Load enables of all counter snapshots
   * - ``u_egress.u_stair.phase_reg[1]``
     - 6,154 (6,134)
     - Rotation amount of the 8 tile-row rotators and the read row of the
       staircase block copy
   * - ``u_egress.u_stair.block_reg[0]``
     - 4,130 (4,136)
     - Half select of the 8 rows read from the frame store (2,048 bits)
   * - ``u_enc.u_stair.u_store.column_reg``, 2 bits
     - 6,144 to 6,145 (6,144)
     - Rotation of the 8 tiles read from the encoder store into tile-row
       order
   * - ``u_enc.u_stair.write_row_reg``, 3 bits
     - 4,100 to 6,142 (4,099 to 6,145)
     - Tile cut of the written row for each of the 8 banks
   * - ``u_enc.out_mode_reg``
     - 1,040 (1,040)
     - Choice between the product and the staircase output beat

Hard-build frame store
----------------------

The hard build holds its frame store in 128 arrays of 16 words of 256 bits
(4,096 bits each). Each array takes one macro and uses 16 of its 64 words.
The soft build is not affected, because all of its arrays are larger.

The macros were chosen over flip-flops and over flip-flops behind one clock
gate a word. The three were compared with ``make synth-hard`` on the RTL of
commit 6879c0b, the other two through ``SYNTH_LIST`` with another RAM
wrapper.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure, commit 6879c0b
     - Flip-flops
     - Gated flip-flops
     - Macros
   * - Area (um²)
     - 374,680
     - 288,150
     - 277,682
   * - Registers
     - 707,013
     - 709,189
     - 149,958
   * - Registers clocked every cycle
     - 628,677
     - 71,621
     - 71,622
   * - Cells
     - 2,478,357
     - 1,447,183
     - 550,366

The macros give the smallest area and a fifth of the registers, and they
leave as few registers on the free-running clock as the gated flip-flops do,
without 2,176 more clock gates and their clock trees.

Demapper
--------

The demapper ``mgw_demap`` is synthesized on its own, with the libraries,
constraints and period of the decoder, and ``make synth`` runs both builds:

.. code-block:: sh

   make synth-demap        # soft build, mgw_demap with HARD=0
   make synth-demap-hard   # hard build, mgw_demap with HARD=1

The results are in ``build/synth-demap-soft/`` or
``build/synth-demap-hard/``, with the files of the decoder's run and three
more.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``units.txt``
     - Cells of the design, of every symbol unit and of the 24 slices, and
       the verdict
   * - ``focus_from.txt``
     - The worst paths that start at a register of a table copy
   * - ``focus_to.txt``
     - The worst paths that end at a register of a table copy

Synthesis groups the cells by instance, so that the cells of each unit can
be counted, and builds each repeated module (the symbol unit and the slice)
once for all its places. Their ports stay as borders in the netlist, a net
that crosses one is left unbuffered, and the estimate does not know the slack
of paths across them. The target fails when a symbol unit has more than
30,000 cells, when any endpoint of the netlist has a negative slack, or when
its slack report is missing or cannot be read.

The 96 symbol units sit in 24 slices of four, each slice with its own table
copy. The table gives the runs at 1876 ps of ``make synth`` on the RTL of
commit d23a794. The run on a clean clone of commit ad435bb gave the same
figures.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``make synth-demap``
     - ``make synth-demap-hard``
   * - Cells
     - 3,046,222
     - 2,602,042
   * - Registers
     - 305,468
     - 243,723
   * - Cells of one symbol unit (cap 30,000)
     - 27,018
     - 23,394 to 23,463
   * - Worst slack, netlist (ps)
     - +89.3
     - +61.9
   * - Failing endpoints
     - 0
     - 0

A unit meets the cap for three reasons:

* The specification cuts the five low bits of every product magnitude and
  the six low bits of every energy, so the metrics are 8 and 12 bits wide.
  The loss of the cut is given in ``ber.rst``.
* The table is decoded once in the register file (``mgw_dm_regs``) into a
  one-hot pick per table entry and dimension, which every table copy holds
  (2,304 bits), so a unit selects a product with an AND-OR of eight terms.
* Each metric is added in one stage, and the minima use plain compares.

Every table-copy load enable comes from registers only, and the register
file squares the magnitudes as a commit is applied, so that the energy stage
only selects and adds. The symbol input is registered in a slice of its own
before the input gearbox, so that no input port reaches the placement of a
beat. The slice adds one cycle to the frame latency (``LAT_DM``).

The input gearbox's registered ready depends on the room its buffer will
have, which in turn depends on whether a beat enters the buffer (late
through the table-ready flag, from ``presetn``) and whether the word pipeline
advances (late from ``m_axis_llr_tready``). The gearbox computes the room for
each of the four outcomes ahead and selects one with those two signals, so
that neither reaches the ready register through the room arithmetic. Before this
split, ``make synth-demap`` missed by -50.1 ps from ``m_axis_llr_tready`` and
``make synth-demap-hard`` by -126.1 ps from ``presetn``, both at the ready
register (commit 6b6f3f4).

Gate level of the demapper
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-demap`` (soft) and ``make gate-demap-hard`` take the netlist of
``make synth-demap`` or ``make synth-demap-hard``, or the one that
``GATE_DEMAP_NETLIST`` names, and simulate it with the platform's RVT cell
models and no delays. Each runs two benches.

* Reset from x (``dv/gate/dm_reset_tb.sv``). Both resets are held low for 16
  cycles and the demapper then idles for 64. Every control output
  (``s_axis_sym_tready``, ``m_axis_llr_tvalid``, ``m_axis_llr_tuser``,
  ``m_axis_llr_tlast``, ``pready``, ``pslverr``, ``irq``, ``dec_commit``)
  must be 0 or 1 from the first rising edge on. ``s_axis_sym_tready`` and
  ``m_axis_llr_tvalid`` must be low while ``rst_n`` is sampled low, the input
  must be ready once it is sampled high, and ``pready`` must follow
  ``presetn``.
* One group (``dv/gate/dm_group_tb.sv``). The bench loads the model's
  ring-switched 64-point format through the register window, commits it and
  sends one marked group of 256 beats, drawn from the model's channel at an
  Es/N0 of 10 dB, with ``m_axis_llr_tready`` low in 10% of the cycles. Every
  LLR of the 384 output beats is compared with the model (the hard build
  compares the label bits), and so are ``tuser`` and ``tlast``. The bench then
  reads DM_COMMIT, DM_IRQ_STATUS and the four counters, and expects one group,
  no resynchronisation, no discarded group and the model's count of saturated
  LLRs.

Both builds pass both benches on the netlists of commit d23a794
(``make gate-demap``, ``make gate-demap-hard``).

``make gate-demap-rtl-soft`` and ``make gate-demap-rtl-hard`` run the group
bench on the RTL. Note that the netlist's LLR data is x after reset until the
first group is demapped, while ``m_axis_llr_tvalid`` is low.

Checks
------

Synthesis must report the clock-gate latch of ``mgw_clock_gate.v`` as the
only latch, and no combinational loop, undriven net or open input. A few
register bits are constants and are removed (for example bit 31 of the status
word in ``u_egress.out_user_reg``).

Not covered by synthesis
------------------------

Hold timing, the fast corner and timing with placed wires and a real clock
tree are covered by layout (``layout.rst``), and the gate-level simulation and
equivalence of the netlists by ``verification.rst``. The netlists at 1782 ps
are used for timing only. They are not laid out, simulated or proved
equivalent.
