Synthesis
=========

The decoder is synthesized to the ASAP7 standard cells of the OpenROAD flow
platform and timed at the slow corner (SS, 0.63 V, 100 C) against the 533 MHz
clock, a period of 1876 ps. Every frame-store array of 4,096 bits or more is
mapped to ``fakeram7_64x256`` macros, so the frame stores of both builds are
in macros. The netlist is flat, and every register keeps the polarity of its
RTL source, so that an equivalence check can pair them.

Running synthesis
-----------------

You run synthesis from the repository root:

.. code-block:: sh

   make synth        # soft build, mgw_top with HARD=0
   make synth-hard   # hard build, mgw_top with HARD=1

Both targets need the ASAP7 platform of OpenROAD-flow-scripts. It is found
through ``FLOW_HOME``, or you can give its folder as ``PLATFORM_DIR``. The
run prints its progress and leaves its results in ``build/synth-soft/`` or
``build/synth-hard/``. Nothing there is kept under version control.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``mgw_top.v``
     - Gate netlist
   * - ``results.txt``
     - Cells, registers, area, worst and total negative slack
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
   * - ``synth.log``
     - The run's messages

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
   * - ``SYNTH_LIST``, ``SYNTH_TOP``
     - ``rtl/<build>.f``, ``mgw_top``
     - Another file list or top module, for example to time one unit

The cells are the RVT libraries of the platform's slow corner with the same
don't-use list as the platform's own flow (the ``x1p`` and ``xp`` sizes, scan
flip-flops and integrated clock gates). The macro Liberty is read last,
because the first library sets the time unit. Note that the platform
characterizes the macro at the typical corner only.

Constraints
-----------

``syn/constraints.sdc`` creates ``clk`` on port ``clk`` with the period that
make passes to it in ``CLOCK_PERIOD``, which is ``SYNTH_PERIOD``. When the
file is read without make, the period is 1876 ps. Every other input and every
output has a maximum delay of 30% of the period (562.8 ps at 1876 ps) and a
minimum delay of 0. ``rst_n`` and ``presetn`` are timed as ordinary data
inputs, which they are, because both resets are synchronous. There are no
false paths or multicycle paths.

Results
-------

Two slack figures are given for each build. The estimate counts the buffer
trees, wires, clock tree and port buffers that layout will add, and it is the
figure that synthesis optimizes for. The netlist figures time the netlist as
written, with an ideal clock, wire loads by fan-out and no buffers on nets of
moderate fan-out. The slew and capacitance violations are on the same
unbuffered nets, and the layout's repair step is expected to remove them.

The figures below are from commit 4632b37. A synthesis of the released RTL
(commit 6879c0b, which adds a reset to the egress last-beat flag and pads the
counter words of the register file) gave 1,453,392 cells, +14.8 ps in the
estimate and +96.1 ps in the netlist for the soft build, and 550,366 cells,
+27.0 ps and +155.9 ps for the hard build, with no failing endpoint in
either. A synthesis of commit 585145e, which takes the scheduler's slot edge
and next channel from registers (see the margin run below), gave 1,455,976
cells, +22.5 ps in the estimate and +19.7 ps in the netlist for the soft
build, and 549,496 cells, +5.7 ps and +64.8 ps for the hard build, again with
no failing endpoint. Its worst soft netlist path runs from
``u_ingress.fill_done_reg`` to the bank enables of the frame store. The worst
paths of each unit below are from commit 4632b37.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Soft build (``make synth``)
     - Hard build (``make synth-hard``)
   * - Cells
     - 1,439,563
     - 549,662
   * - Registers
     - 296,268
     - 149,957
   * - Macros
     - 384
     - 128
   * - Area (um²)
     - 788,697
     - 277,623
   * - Worst slack, estimate (ps)
     - +11.2
     - +12.0
   * - Worst slack, netlist (ps)
     - +52.6
     - +100.0
   * - Total negative slack, netlist (ps)
     - 0
     - 0
   * - Failing endpoints, netlist
     - 0
     - 0
   * - Nets over the slew limit, netlist
     - 25,343
     - 8,392
   * - Nets over the capacitance limit, netlist
     - 35
     - 12
   * - Run time on 6 threads
     - 11 min 36 s
     - 2 min 35 s
   * - Peak memory
     - 4.3 GB
     - 1.8 GB

The registers of both builds are mostly in the lanes and in the frame-store
read and write networks. The run times were taken on a shared machine and
vary with its load.

Synthesis builds a path only as fast as the clock needs and spends the rest
on area, for example on ripple-carry adders where they fit. The worst slack of
the estimate therefore stays a few tens of picoseconds above zero whatever the
depth of the logic, and a path near the top of ``estimate.txt`` is not
necessarily deep. The netlist slack of the same path, with an ideal clock and
no added buffers, is usually far larger.

Critical paths
--------------

The table lists the worst path of each unit. The netlist slack is that of the
unit's worst endpoint in ``paths.txt``, with ``SYNTH_PATHS`` set to 5000 for
the soft build and 3000 for the hard build so that every unit appears. The
estimate slack is given where ``estimate.txt`` names the path.

.. list-table::
   :header-rows: 1
   :widths: 13 27 15 15 30

   * - Unit
     - Start and end
     - Soft (ps), ``make synth``
     - Hard (ps), ``make synth-hard``
     - Logic
   * - Egress
     - ``check_buffer_reg`` to ``stripe_flags_reg``
     - +11.2 estimate, +542.1 netlist
     - +12.0 estimate, +413.9 netlist
     - Selects one of the two stripe buffers and computes S1, S3 and parity
       of 16 rows (``mgw_egress.v``, ``mgw_eg_check.v``, ``mgw_syndrome.v``)
   * - Ingress
     - ``u_scale`` ``first_reg``, ``second_reg`` and ``third_reg`` to
       ``sum_over_reg``
     - +13.0 estimate, +161.9 netlist
     - Not present
     - Scale shift select fanned out to 512 LLRs, three-term sum with
       rounding, and the saturation compare (``mgw_in_scale.v``)
   * - Monitor
     - ``presetn`` to the counters' ``low_reg``
     - +31.5 estimate
     - +106.5 estimate
     - Reset input fanned out to the 48-bit counters (``mgw_mon.v``)
   * - Scheduler
     - ``count_first_reg`` to the channel's ``ones_reg``
     - +52.6 netlist
     - +121.9 netlist (``time_reg`` to ``done_due_reg``)
     - Corrected-ones sum of a half-iteration (``mgw_sched.v``,
       ``mgw_sched_chan.v``)
   * - Registers
     - ``paddr`` to ``prdata``
     - +70.0 estimate, +82.8 netlist
     - +86.2 estimate, +138.7 netlist
     - Address decode and read select, input to output (``mgw_regs.v``)
   * - Ingress to frame store
     - ``u_ingress.fill_done_reg`` to the frame store's ``st_en_reg``
     - +416.9 netlist
     - +100.0 netlist
     - Decode start and the state-store enables of every set and bank
       (``mgw_sched.v``, ``mgw_fbuf.v``)
   * - Egress
     - ``m_axis_info_tready`` to ``out_data_reg``
     - +186.7 netlist
     - Not present
     - Output backpressure to the output register enables
       (``mgw_egress.v``)
   * - Frame store
     - ``u_sched.time_reg`` to the frame store's ``st_en_reg``
     - Not present
     - +179.8 netlist
     - Next read of the scheduler to the bank enables (``mgw_sched.v``,
       ``mgw_fbuf.v``)
   * - Encoder
     - ``m_axis_enc_tready`` to the encoder's output and column registers
     - +256.3 netlist
     - +226.9 netlist
     - Output backpressure to the register enables (``mgw_enc.v``,
       ``mgw_enc_col.v``)
   * - Lane
     - ``h_reg`` to ``out_ones_reg`` and ``out_zeros_reg``
     - +318.3 netlist
     - +330.0 netlist
     - Population counts of corrected ones and zeros (``mgw_sabm.v``,
       ``mgw_popcount.v``)

The ingress scaler takes two stages. The first selects the three shifted
copies of ``|x|``, adds them with the rounding constant and registers the
three magnitude bits, the overflow and the sign of every LLR. The second
saturates the magnitude and writes it to the staging register, whose slot is
decoded a stage earlier. The fill latency is 4 cycles because of the extra
stage.

Two lane paths are shortened without a change of the lane latency. The flag
that an input bit differs from its stored decision is reduced to 16 groups in
stage 1 and finished on the way to stage 2, because the weight from the frame
store's ``out_tag_reg`` reaches every position of the 16 lanes through a large
buffer tree. The changed report of the choice stage is taken from the flip
positions instead of an OR over the 256 flips, which came late behind the
veto.

No endpoint of either netlist fails. The estimate also times the lane on its
own, with port times that synthesis derives from the design around it. There
the path from ``out_ok_reg`` to the 256 success flags of ``out_st`` misses by
36.7 ps in the soft build. The same path is not among the 5,000 worst
endpoints of the soft netlist, and the estimate of the whole design does not
name it.

Margin at 95% of the period
---------------------------

Because synthesis spends whatever slack it has on area, the run at 1876 ps
cannot show how much margin the design has. Both builds are therefore also
synthesized at 95% of the period, 1782 ps, with port budgets of 534.6 ps:

.. code-block:: sh

   make synth SYNTH_PERIOD=1782 SYNTH_THREADS=4 SYNTH_PATHS=5000
   make synth-hard SYNTH_PERIOD=1782 SYNTH_THREADS=4 SYNTH_PATHS=3000

The first run, of commit f7a4b9f, failed in the soft netlist. Its 32 failing
endpoints were the channel and state enables (``ch_en_reg``, ``st_en_reg``)
of the 16 banks of set 0 in the frame store, all starting at the scheduler's
``time_reg``, with a worst slack of -12.9 ps and a total of -413.5 ps. The
path ran through the increment of the cycle counter to the next channel, the
channel's start decision and the set decode, and fanned out to the bank
enables. The estimate met with +4.3 ps. The hard build met with +28.3 ps in
the estimate and +27.7 ps in the netlist.

The scheduler now takes its slot edge and next channel from two registers
that are loaded a cycle ahead from the counter (``slot_edge_reg``,
``next_chan_reg`` in ``mgw_sched.v``). Nothing else changes, and the latency
stays at 441 cycles (``make top TEST=target_latency SEED=202``). The unit
test of the scheduler, its proof (``make formal-sched``) and the top-level
tests ``smoke``, ``target_throughput``, ``inv_order_latency``, ``hard_smoke``
and ``enc_random`` pass with the change. The table gives the runs of commit
585145e.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure at 1782 ps
     - Soft build (``make synth``)
     - Hard build (``make synth-hard``)
   * - Cells
     - 1,456,688
     - 547,898
   * - Registers
     - 296,271
     - 149,960
   * - Macros
     - 384
     - 128
   * - Area (um²)
     - 790,042
     - 277,488
   * - Worst slack, estimate (ps)
     - +27.1
     - +14.8
   * - Worst slack, netlist (ps)
     - +51.4
     - +29.4
   * - Total negative slack, netlist (ps)
     - 0
     - 0
   * - Failing endpoints, netlist
     - 0
     - 0
   * - Nets over the slew limit, netlist
     - 25,286
     - 8,398
   * - Nets over the capacitance limit, netlist
     - 26
     - 6
   * - Run time on 4 threads
     - 19 min 10 s
     - 3 min 47 s
   * - Peak memory
     - 3.8 GB
     - 1.7 GB

The first soft run took 2 min 53 s. The one in the table took 19 min 10 s,
because the machine was far more heavily loaded then.

The worst path of the estimate is the egress check in both builds, as at
1876 ps. The table lists the worst netlist path of each unit at 1782 ps, as
``paths.txt`` gives it. A unit that is missing had no endpoint among the
5,000 (soft) or 3,000 (hard) worst.

.. list-table::
   :header-rows: 1
   :widths: 16 34 15 15 20

   * - Unit
     - Start and end
     - Soft (ps)
     - Hard (ps)
     - Source
   * - Scheduler
     - ``count_chan_reg`` to the channel's ``ones_reg`` (hard), ``next_chan_reg``
       to ``done_due_reg`` (soft)
     - +269.9
     - +29.4
     - ``mgw_sched.v``, ``mgw_sched_chan.v``
   * - Egress queue
     - ``u_queue.head_reg`` to ``u_queue.due_reg``
     - +51.4
     - +49.2
     - ``mgw_eg_queue.v``
   * - Registers
     - ``paddr`` to ``prdata``
     - +97.4 (+73.4 estimate)
     - +90.8 (+70.0 estimate)
     - ``mgw_regs.v``
   * - Ingress to scheduler
     - ``u_ingress.fill_done_reg`` to ``u_sched.rd_tag_reg``
     - +148.9
     - +260.5
     - ``mgw_sched.v``
   * - Ingress to frame store
     - ``u_ingress.fill_done_reg`` to the frame store's ``ch_en_reg``
     - +194.7
     - +173.4
     - ``mgw_sched.v``, ``mgw_fbuf.v``
   * - Egress
     - ``m_axis_info_tready`` to ``buffer_busy_reg``
     - Not listed
     - +214.5
     - ``mgw_egress.v``
   * - Lane
     - ``h_reg`` to ``out_zeros_reg``
     - +245.0
     - +217.7
     - ``mgw_sabm.v``, ``mgw_popcount.v``
   * - Egress to frame store
     - ``u_queue.head_reg`` to the frame store's ``st_addr_reg``
     - +247.1
     - +294.6
     - ``mgw_egress.v``, ``mgw_fbuf.v``
   * - Ingress scaler
     - ``first_reg`` to ``sum_over_reg``
     - +261.7 (+29.5 estimate, from ``third_reg``)
     - Not present
     - ``mgw_in_scale.v``
   * - Monitor
     - ``low_reg`` to ``low_reg`` of one counter
     - +294.3
     - +286.4 (+157.1 estimate, from ``presetn``)
     - ``mgw_mon.v``
   * - Encoder
     - ``m_axis_enc_tready`` to the column ``remainder_reg``
     - Not listed
     - +373.0
     - ``mgw_enc.v``, ``mgw_enc_col.v``

The estimate of the lane on its own still misses on the path from
``out_ok_reg`` to the success flags of ``out_st``, by 36.6 ps in the soft
build, as it did at 1876 ps, because synthesis requires those outputs 94 ps
after the clock. The hard lane meets with +84.0 ps. The path is not among
the 5,000 worst endpoints of the soft netlist.

Clock gates
-----------

Each ``mgw_clock_gate`` becomes a low-transparent latch (``DLLx1``) and an
``AND2x2`` on the clock, because the integrated clock gates are on the
don't-use list. The soft build has 12 gates a lane (192 latches) and the hard
build 10 a lane (160 latches). Note that the gated clock
drives up to 277 flip-flops from the AND gate, so the clock tree must be
built behind it.

Hard-build frame store
----------------------

The hard build holds its frame store in 128 arrays of 16 words of 256 bits
(4,096 bits each, 524,288 bits in all). The RAM wrapper places every array of
4,096 bits or more in ``fakeram7_64x256`` macros, so each hard-build array
takes one macro and uses 16 of its 64 words. The soft build is not affected,
because all of its arrays are larger.

Three ways of building these arrays were synthesized with ``make synth-hard``.
The flop and gated-flop versions were run with ``SYNTH_LIST`` naming a copy
of the file list with another RAM wrapper. The gated version gives each
stored word, and the read register, an ``mgw_clock_gate`` enabled by its
write or read, which is 17 gates an array. Registers clocked every cycle are
the flip-flops whose clock pin is on ``clk`` in the netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure (``make synth-hard``)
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
   * - Macros
     - 0
     - 0
     - 128

The macros were chosen. They give the smallest area and a fifth of the
registers, and leave as few registers on the free-running clock as the gated
flops do, without 2,176 more clock gates and the clock trees behind them. You
should note that the macros are characterized at the typical corner only, and
that the hard build now has 128 macros to place.

Demapper
--------

The demapper ``mgw_demap`` is synthesized on its own, with the libraries,
constraints and period of the decoder:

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
     - Cells of the design, of every symbol unit and of the 12 slices, and
       the verdict
   * - ``focus_from.txt``
     - The worst paths that start at a register of a table copy
   * - ``focus_to.txt``
     - The worst paths that end at a register of a table copy

Synthesis groups the cells by instance, so that every cell name begins with
the path of its instance and the cells of each unit can be counted. It then
builds each repeated module, the symbol unit and the slice, once for all its
places. Their ports stay as borders in the netlist, a net that crosses one is
left unbuffered, and the estimate does not know the slack of paths across
them. The target fails when a symbol unit has more than 30,000 cells or when
any endpoint of the netlist has a negative slack.

Results of the demapper
~~~~~~~~~~~~~~~~~~~~~~~

The figures below are from the RTL of commit 39c7e61, with
``make synth-demap SYNTH_THREADS=3 SYNTH_PATHS=50``. The demapper holds its 96
symbol units in 24 slices of four, each slice with its own table copy.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure (``make synth-demap``)
     - Soft build
   * - Cells
     - 4,752,670
   * - Registers
     - 375,981
   * - Area (um²)
     - 630,711
   * - Cells of one symbol unit (target at most 30,000)
     - 45,868
   * - Cells of the 24 slices
     - 4,556,760, of which 153,432 outside the units
   * - Cells outside the slices (input, output, registers)
     - 195,910
   * - Worst slack, estimate (ps)
     - -7
   * - Worst slack, netlist (ps)
     - +29.1
   * - Total negative slack, netlist (ps)
     - 0
   * - Peak memory
     - 6.4 GB

The target fails on the cell count of a symbol unit only, and the timing
meets. Every symbol unit has the same 45,868 cells, because synthesis builds
the unit once. By the rough count of an earlier run, a third of all gates of
the demapper are the selections of one product out of eight for each table
entry and dimension (``choice[j]`` in ``mgw_dm_sym.v``). The carry-save sums
of the metrics and the shift-and-add products come next, with about a tenth
each. Two rounds of reduction in the unit took it from 46,120 to 43,492 cells
at one stage, and the pipelining for timing added some back; the 30,000-cell
cap is not reached (see the known issues in ``verification.rst``).

The estimate misses by 7 ps on the ports of the symbol units inside a slice,
from the input's ``word_reg`` to a unit's ``sym``, where synthesis gives each
side of a module border a share of the period that it guesses. The flat
netlist has no failing endpoint on that path or any other.

The first run of the target, on the RTL of commit d82b811 with 12 slices of
eight units, failed by -660.5 ps in the netlist, with 29,048 failing
endpoints in three groups. The fixes were made in the RTL, with the latency
and the clock kept.

.. list-table::
   :header-rows: 1
   :widths: 26 26 12 36

   * - Start
     - End
     - Worst at d82b811 (ps)
     - Fix
   * - ``rst_n``
     - Table copy ``mag_reg``
     - -660.5
     - No RTL change was aimed at it. In the run above it meets with
       +477.6 ps, because synthesis buffers the load enable inside each of
       the 24 table copies (``BUFx12`` and ``INVx11`` cells on the path).
   * - Register file, ``act_tab_reg``
     - Register file, ``energy_reg``
     - -415.9
     - The magnitudes are squared as a commit is applied, so that the
       energy stage only selects and adds.
   * - Table copy, ``u_table/tab_reg``
     - Unit stage 1, ``metric_reg``
     - -180.8
     - Four units a table copy instead of eight halves the fan-out of a
       table bit, and stage 1 keeps the lower carry of each metric for
       stage 2.

A second run (commit 5389ae9) still failed by -70.2 ps, from ``paddr`` to
``prdata`` through the register file's read selection and on the squares of
the magnitudes. Commit 39c7e61 decodes the register pages side by side and
sums each square as a balanced tree, and the run above meets.

The hard build of commit 39c7e61 (``make synth-demap-hard``) has 4,017,583
cells, 290,047 registers and an area of 539,025 um². Each symbol unit has
39,003 cells, over the cap as in the soft build. The estimate misses by 7 ps
on the same unit border as the soft build, but the netlist fails by
-551.7 ps at 5,028 endpoints. Of these, 4,608 are the magnitude registers of
the 24 table copies, on the path from ``s_axis_sym_tuser`` through the
resynchronisation test of the input stage to the load enable of the copies,
which synthesis left unbuffered at 192 loads a copy. The soft build's run
buffers the same net inside each copy and meets by +477.6 ps. The other
endpoints are 384 metric registers of stage 1 (the table fan-out), 24
first-word flags of the table copies, eight bits of ``prdata`` and four
output-stage registers. The fix to make is in the RTL: the magnitudes of a
copy can be loaded whenever the word at the head of the input buffer is a
group's first word and the units advance, without the resynchronisation and
reset terms, because a load in a cycle that then loads no word is harmless.
That takes the input port off the path. It was not made in time.

At commit d82b811 the hard build had 3,938,193 cells and 38,811 a unit, and
its netlist failed by -369.9 ps on the energy sum and by -159.4 ps on the
table fan-out.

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

``make gate-demap-rtl-soft`` and ``make gate-demap-rtl-hard`` run the group
bench on the RTL. It passed on the RTL of commit 221a281 in both builds, and
failed as it should when the bench wrote an output shift one higher than the
model's.

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - RTL commit
     - Result
   * - Reset from x and one group, soft netlist (4,752,670 cells)
     - ``make gate-demap``
     - 39c7e61
     - pass
   * - Reset from x and one group, hard netlist (4,017,583 cells)
     - ``make gate-demap-hard``
     - 39c7e61
     - pass
   * - Reset from x, soft netlist (4,633,898 cells)
     - ``make gate-demap-reset-soft``
     - d82b811
     - pass, every control output known from the first edge
   * - One group on the soft netlist
     - ``make gate-demap-group-soft``
     - d82b811
     - pass, 196,608 LLRs and 45,645 saturations as the model gives
   * - Reset from x and one group, soft netlist
     - ``make gate-demap-soft``
     - 221a281, 24a9b76
     - pass
   * - Reset from x, hard netlist (3,938,193 cells)
     - ``make gate-demap-reset-hard``
     - d82b811
     - pass, every control output known from the first edge
   * - One group on the hard netlist
     - ``make gate-demap-group-hard``
     - d82b811
     - pass, 196,608 label bits as the model gives

Note that the netlist's LLR data is x after reset until the first group is
demapped, while ``m_axis_llr_tvalid`` is low.

Checks
------

Synthesis reports the clock-gate latch of ``mgw_clock_gate.v`` as the only
latch, and no combinational loop, undriven net or open input. Twelve register
bits of the soft build and 22 of the hard build are constants (for example,
bit 31 of the status word in ``u_egress.out_user_reg``).

Not run
-------

Layout, hold timing, gate-level simulation and equivalence of the 1876 ps
netlists are described in ``layout.rst`` and ``verification.rst``. The
following steps were not run at 1782 ps, so their results are not known:

* Layout of any block, and timing with placed wires and a real clock tree.
* Hold timing, and any timing at the fast corner.
* Gate-level simulation and equivalence of the 1782 ps netlists.
