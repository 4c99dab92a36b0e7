Synthesis
=========

The decoder is synthesized to the ASAP7 standard cells of the OpenROAD flow
platform and timed at the slow corner (SS, 0.63 V, 100 C) against the 533 MHz
clock, a period of 1876 ps. The soft build maps every frame-store array of
more than 4,096 bits to ``fakeram7_64x256`` macros, and the hard build keeps
all of its arrays in flip-flops. The netlist is flat, and every register keeps
the polarity of its RTL source, so that an equivalence check can pair them.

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
     - The ten worst paths in full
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

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make synth``, ``make synth-hard``)
     - Soft build
     - Hard build
   * - Cells
     - 1,407,254
     - 2,439,476
   * - Registers
     - 278,335
     - 699,143
   * - Macros
     - 384
     - 0
   * - Area (um²)
     - 782,089
     - 370,922
   * - Worst slack, estimate (ps)
     - +0.9
     - +7.2
   * - Worst slack, netlist (ps)
     - -1104.0
     - +148.6
   * - Total negative slack, netlist (ps)
     - -608,836
     - 0
   * - Failing endpoints, netlist
     - 896
     - 0
   * - Nets over the slew limit, netlist
     - 21,292
     - 6,394
   * - Nets over the capacitance limit, netlist
     - 313
     - 0
   * - Run time on 6 threads
     - 2 min 7 s
     - 3 min 3 s
   * - Peak memory
     - 4.8 GB
     - 6.3 GB

The registers of the soft build are mostly in the lanes and the frame-store
read and write networks. In the hard build every frame-store array is exactly
4,096 bits, so all 128 of them stay in flip-flops, and most of its area is
sequential.

Critical paths
--------------

The table lists the worst paths by unit. Slack is that of the estimate unless
the netlist is named.

.. list-table::
   :header-rows: 1
   :widths: 14 30 10 46

   * - Unit
     - Start and end
     - Slack (ps)
     - Logic
   * - Ingress
     - ``u_scale`` ``first_reg`` to ``staging_reg``
     - +0.9
     - Scale shift select fanned out to 512 LLRs, three-term sum with
       rounding and saturation, and the staging write select
       (``mgw_in_scale.v``, ``mgw_ingress.v``)
   * - Egress
     - ``check_buffer_reg`` to ``stripe_flags_reg``
     - +7.2 hard
     - Selects one of the two stripe buffers and computes S1, S3 and parity
       of 16 rows (``mgw_egress.v``, ``mgw_eg_check.v``, ``mgw_syndrome.v``)
   * - Registers
     - ``paddr`` to ``prdata``
     - +64.0
     - Address decode and read select, input to output (``mgw_regs.v``)
   * - Frame store
     - ``u_wr.ch_set_reg`` to the channel macros' ``ce_in``, ``we_in`` and
       ``addr_in``
     - -1104.0 netlist
     - Set decode and bank enables, one gate driving 64 macro pins
       (``mgw_fbuf.v``, ``mgw_fbuf_wr.v``)
   * - Frame store
     - ``u_wr.st_valid_reg`` and ``st_set_reg`` to the state macros
     - about -950 netlist
     - Write select and address select of 32 macros a set (``mgw_fbuf.v``)
   * - Egress and scheduler
     - ``u_sched.done_stamp_reg`` to the state macros' ``ce_in``
     - about -820 netlist
     - Frame age, due compare, launch, read set select and macro enables
       (``mgw_egress.v``, ``mgw_fbuf.v``)

Every failing endpoint of the soft netlist is a macro control pin. These
paths fail on nets of 32 to 77 loads that are left unbuffered until layout,
and the estimate, which buffers them, finds them met. They are still the
riskiest paths in layout, because the 384 macros spread each net across the
die. Registering a one-hot set decode and per-set enables one cycle earlier,
and the egress due flag one cycle ahead of the launch, would take them off
the critical path without changing any latency.

Clock gates
-----------

Each ``mgw_clock_gate`` becomes a low-transparent latch (``DLLx1``) and an
``AND2x2`` on the clock, because the integrated clock gates are on the
don't-use list. The soft build instantiates 12 gates a lane, and 32 of its
192 gates merge with a twin, because the two gates in ``mgw_lr_search`` have
the same enables as the second and third pass gates of ``mgw_sabm``. The hard
build has 10 gates a lane and no twins. Note that the gated clock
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
     - 277,435
   * - Registers
     - 707,013
     - 709,189
     - 149,957
   * - Registers clocked every cycle
     - 628,677
     - 71,621
     - 71,621
   * - Cells
     - 2,478,357
     - 1,447,183
     - 544,858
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
latch, and no combinational loop, undriven net or open input. Ten register
bits of the soft build and 22 of the hard build are constants (for example,
bit 31 of the status word in ``u_egress.out_user_reg``).

Not run
-------

The following steps were not run, so their results are not known:

* Layout, and timing with placed wires and a real clock tree.
* Hold timing, and any timing at the fast corner.
* Equivalence of the netlists with the RTL.
* Gate-level simulation.
