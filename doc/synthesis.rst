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

``syn/constraints.sdc`` creates ``clk`` on port ``clk`` with a period of
1876 ps. Every other input and every output has a maximum delay of 30% of
the period (562.8 ps) and a minimum delay of 0. ``rst_n`` and ``presetn`` are
timed as ordinary data inputs, which they are, because both resets are
synchronous. There are no false paths or multicycle paths.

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
either. The worst paths of each unit below are from commit 4632b37.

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

Checks
------

Synthesis reports the clock-gate latch of ``mgw_clock_gate.v`` as the only
latch, and no combinational loop, undriven net or open input. Twelve register
bits of the soft build and 22 of the hard build are constants (for example,
bit 31 of the status word in ``u_egress.out_user_reg``).

Not run
-------

The following steps were not run, so their results are not known:

* Layout, and timing with placed wires and a real clock tree.
* Hold timing, and any timing at the fast corner.
* Equivalence of the netlists with the RTL.
* Gate-level simulation.
