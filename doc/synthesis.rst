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
   * - ``fanout.txt``
     - Every register output with ``SYNTH_FANOUT_MIN`` or more loads,
       counted through buffers and inverters, most loads first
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
   * - ``SYNTH_FANOUT_MIN``
     - 500
     - Fewest loads of a register listed in ``fanout.txt``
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

The table gives the runs of commit 75f57d5, in which the frame store's
controls reach its banks, slices and lanes through copies of their own (see
Frame-store networks). Both builds were synthesized at 1876 ps and at 95% of
the period, 1782 ps (see Margin at 95% of the period), with ``SYNTH_PATHS``
of 5000 (soft) and 3000 (hard) and ``SYNTH_THREADS=3``. No endpoint fails in
any of the four runs.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Figure, commit 75f57d5
     - Soft, 1876 ps
     - Hard, 1876 ps
     - Soft, 1782 ps
     - Hard, 1782 ps
   * - Cells
     - 1,429,068
     - 545,539
     - 1,430,006
     - 547,400
   * - Registers
     - 300,252
     - 152,381
     - 300,252
     - 152,381
   * - Macros
     - 384
     - 128
     - 384
     - 128
   * - Area (um²)
     - 786,279
     - 277,856
     - 786,769
     - 277,928
   * - Worst slack, estimate (ps)
     - +19.5
     - +13.9
     - +30.0
     - +7.5
   * - Worst slack, netlist (ps)
     - +69.8
     - +79.3
     - +61.4
     - +37.1
   * - Failing endpoints, netlist
     - 0
     - 0
     - 0
     - 0
   * - Nets over the slew limit, netlist
     - 27,914
     - 9,407
     - 27,885
     - 9,376
   * - Nets over the capacitance limit, netlist
     - 23
     - 5
     - 9
     - 11
   * - Run time on 3 threads
     - 6 min 2 s
     - 2 min 46 s
     - 5 min 59 s
     - 4 min 2 s
   * - Peak memory
     - 3.9 GB
     - 1.7 GB
     - 3.8 GB
     - 1.6 GB

The worst netlist path at 1876 ps runs from ``paddr`` to ``prdata`` in both
builds. At 1782 ps it runs from ``s_axis_llr_tlast`` to the ingress
``age_reg`` in the soft build and from ``s_axis_llr_tvalid`` to the ingress
``beat_reg`` in the hard build. The worst estimated path of all four runs is
the egress row check, from a copy of the buffer select to the stripe flags,
as before.

The runs of commit 216b222, before that rework, gave the figures below.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Figure, commit 216b222
     - Soft, 1876 ps
     - Hard, 1876 ps
     - Soft, 1782 ps
     - Hard, 1782 ps
   * - Cells
     - 1,442,468
     - 542,182
     - 1,450,349
     - 542,950
   * - Registers
     - 298,349
     - 150,671
     - 298,349
     - 150,671
   * - Macros
     - 384
     - 128
     - 384
     - 128
   * - Area (um²)
     - 786,144
     - 276,928
     - 786,710
     - 276,955
   * - Worst slack, estimate (ps)
     - +43.7
     - +9.7
     - +10.5
     - +16.8
   * - Worst slack, netlist (ps)
     - +3.1
     - +61.4
     - +117.0
     - +88.0
   * - Failing endpoints, netlist
     - 0
     - 0
     - 0
     - 0
   * - Nets over the slew limit, netlist
     - 27,828
     - 9,364
     - 27,916
     - 9,371
   * - Nets over the capacitance limit, netlist
     - 42
     - 11
     - 33
     - 6
   * - Peak memory
     - 4.2 GB
     - 1.7 GB
     - 4.1 GB
     - 1.7 GB

The first runs of this work, of commit 155b08b, failed in the soft netlist.
At 1876 ps 32 endpoints missed by up to -10.1 ps, from
``u_ingress.fill_done_reg`` through the start decision to the frame store's
channel enables (``ch_en_reg``), because the fill flag and the start decision
each drove about 85 loads. At 1782 ps 6 endpoints missed by up to -36.4 ps,
from a copy of the scale shifts through the ingress sum to
``sum_over_reg``. Both estimates met (+24 ps and +4 ps), and the hard build
met at both periods. The scheduler now latches its record without the fill
flag and a channel takes all but the first half's fields a cycle after its
start. The scale shifts are copied for every 16 LLRs, and the sum adds only
the parts below the saturation limit. Commit 8130eb5 then met at 1782 ps
(+47.2 ps in the netlist, +9.6 ps in the estimate) but missed at 1876 ps by
-6.6 ps at 35 endpoints, from the scheduler's ``pend_valid_reg``, which now
also enabled the 70 record bits, to the frame store's state addresses
(``st_addr_reg``). The record loads now take a copy of that flag
(``pend_hold_reg``). With that copy (commit 4b73663) the hard build missed at
1782 ps by -94.9 ps at 15 endpoints, from the egress queue's ``head_reg``
through the launch decision and the push to the queue's ``due_reg`` and
record enables. The queue now stores every offered record in its tail slot
and only the push marks the slot valid, so the launch decision no longer
enables the 44 record bits of a slot. That run (commit 5849592) missed in the
hard build at 1782 ps by -52.6 ps at one endpoint, from the scheduler's
``next_chan_reg`` through the finishing channel's stamp to ``done_due_reg``,
because synthesis shared one subtractor between the two channels' due
compares. Each channel's due flag is now registered a cycle ahead from the
counter and its stamp (``due_ahead_reg``). That run (commit d65d00c) missed
in the hard build by -175.7 ps at 468 endpoints at 1876 ps, from
``m_axis_info_tready`` to the egress ``out_data_reg``, and by -44.9 ps at 377
endpoints at 1782 ps, from the egress ``beat_reg`` to the same registers,
because synthesis folded the load enable into the row selection. The next
output beat is now a kept net (``out_next``), as the encoder's rows are, and
the table gives the runs of commit 216b222.

Netlist slacks behind a register with many loads move by tens of
picoseconds from one run to the next, because synthesis leaves the buffer
trees of those nets to layout and times the netlist with whatever driver it
chose, so a copy stays in the RTL even where one run met without it.

The older figures below are from commit 4632b37. A synthesis of the released RTL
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

Six-iteration mode
~~~~~~~~~~~~~~~~~~

The six-iteration mode adds the running mode and held-frame count to
ingress, the mode's launch time to the scheduler and the egress queue, the
weights and thresholds of iterations 5 and 6 to the register file and the
scheduler, and four counters to the monitor. Both builds were synthesized
again on the final RTL of the mode, commit 5704859, at both periods with
``make synth``, ``make synth-hard`` and ``SYNTH_PERIOD=1782``. No endpoint
fails in any of the four runs.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Figure, commit 5704859
     - Soft, 1876 ps
     - Hard, 1876 ps
     - Soft, 1782 ps
     - Hard, 1782 ps
   * - Cells
     - 1,424,359
     - 543,937
     - 1,431,714
     - 544,213
   * - Registers
     - 299,073
     - 151,181
     - 299,073
     - 151,181
   * - Macros
     - 384
     - 128
     - 384
     - 128
   * - Area (um²)
     - 785,694
     - 277,164
     - 786,107
     - 277,188
   * - Worst slack, estimate (ps)
     - +16
     - +12
     - +24
     - +18
   * - Worst slack, netlist (ps)
     - +102.5
     - +68.1
     - +79.4
     - +71.7
   * - Failing endpoints, netlist
     - 0
     - 0
     - 0
     - 0
   * - Nets over the slew limit, netlist
     - 27,622
     - 9,387
     - 27,771
     - 9,308
   * - Nets over the capacitance limit, netlist
     - 34
     - 10
     - 19
     - 7
   * - Peak memory
     - 4.1 GB
     - 1.7 GB
     - 4.0 GB
     - 1.7 GB

The first runs of the mode failed in the netlist, each on the start-of-frame
decision of ingress, which the mode had lengthened. The fixes are in the RTL,
and neither latency changed.

.. list-table::
   :header-rows: 1
   :widths: 14 22 12 52

   * - Commit
     - Path
     - Worst (ps)
     - Fix
   * - eb02b01, hard, 1876 ps
     - ``rst_n`` through the beat handshake to ``beat_reg`` and the
       allocator's ``fill_free_reg``
     - -170.4
     - Only the commit take and the monitor events leave the datapath's
       reset domain, so only they are gated by ``rst_n``. Every register
       behind the other decisions is reset at that edge anyway.
   * - 4b9ffe1, soft, 1876 ps
     - ``s_axis_llr_tvalid`` through the start of frame and the held-frame
       sum to the registered mode flags
     - -245.0
     - The events of a cycle are registered and summed in the next cycle,
       so the count, and the mode check taken from it, come from registers
       alone and are ready before the stream inputs arrive.
   * - 2f5d957, hard, 1876 ps
     - ``s_axis_llr_tvalid`` through the buffer tree of the scaler's load
       enables to ``beat_reg``
     - -59.0
     - The scaler's enables take a copy of the ready flag of their own, so
       their buffer tree hangs off its own gate and not off the handshake of
       the framing logic.

The worst estimated path of all four final runs is the egress row check,
from a copy of the buffer select to the stripe flags, as before the mode.

Critical paths
--------------

The tables list the worst path of each unit. The netlist slack is that of
the unit's worst endpoint in ``paths.txt``, with ``SYNTH_PATHS`` set to 5000
for the soft build and 3000 for the hard build so that every unit appears.
The estimate slack is given where ``estimate.txt`` names the path. The first
table gives the runs of commit 75f57d5 at 1876 ps.

.. list-table::
   :header-rows: 1
   :widths: 18 42 20 20

   * - Unit
     - Start and end
     - Soft (ps)
     - Hard (ps)
   * - Registers
     - ``paddr`` to ``prdata``
     - +69.8 (+79.1 estimate)
     - +79.3 (+84.9 estimate)
   * - Ingress
     - ``s_axis_llr_tlast`` to ``age_reg`` (soft), ``rst_n`` to
       ``seq_reg`` (hard)
     - +168.5
     - +308.9
   * - Egress to frame store
     - ``u_queue.head_reg`` to the frame store's ``st_addr_reg`` (soft)
       and ``st_en_reg`` (hard)
     - +260.2
     - +183.7
   * - Lane
     - ``h_reg`` to ``out_ones_reg`` and ``out_zeros_reg``
     - +314.9
     - +330.0
   * - Scheduler
     - ``count_first_reg`` to the channel's ``ones_reg`` (soft),
       ``next_chan_reg`` to ``ev_corr_ones_reg`` (hard)
     - +322.1
     - +320.1
   * - Ingress scaler
     - ``third_reg`` to ``sum_over_reg``
     - +384.3
     - Not present
   * - Egress
     - ``g_check_row[*].select_reg`` to ``stripe_flags_reg``
     - +387.7 (+19.5 estimate)
     - +525.1 (+13.9 estimate)
   * - Ingress to scheduler
     - ``u_ingress.fill_done_reg`` to ``u_sched.rd_tag_reg``
     - +398.1
     - +474.8
   * - Ingress to frame store
     - ``u_ingress.fill_done_reg`` to the frame store's ``ch_en_reg``
     - +428.6
     - +523.5
   * - Monitor
     - ``presetn`` to the counters' ``low_reg``
     - +437.4 (+65.2 estimate)
     - +388.5 (+69.4 estimate)
   * - Encoder
     - ``m_axis_enc_tready`` to ``code_data_reg`` (soft), ``code_beat_reg``
       to the column ``remainder_reg`` (hard)
     - +620.3
     - +533.8

The estimate of the lane on its own misses by 34.4 ps from ``out_ok_reg`` to
the success flags of ``out_st`` in the soft build (34.1 ps at 1782 ps), as
described below for the older runs. The table below gives the runs of commit
4632b37.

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
positions of attempt A instead of an OR over the 256 flips, which came late
behind the veto. A retry that is taken always flips a bit, because a retry
that only undid its own flip of the least reliable bit would mean the input
was a codeword, so attempt A would have been taken. It therefore counts as a
change without a check, and the lane checker asserts that the changed report
equals an input change or any flip.

The encoder moves its coded rows, column states and output beat in 16 groups
of 16 columns. Each group takes its load enables from its own copies of the
three stage flags, and the next state of each column and the two output rows
are kept as nets of their own (``(* keep *)``), so that the output ready
reaches every register through its enable multiplexer alone. The first run of
commit ef963aa had failed in the soft netlist by -219.0 ps at 408 endpoints
from ``m_axis_enc_tready`` to the column and output registers. With the
copies alone the same path failed by -228.1 ps, because synthesis folded the
enable into the update logic, and with the kept next states it meets (see
the runs below).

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
because the machine was far more heavily loaded then. The runs of commits
216b222 and 75f57d5 at 1782 ps are in the tables under Results, and both
builds meet in each.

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

Register fan-out
----------------

Every run writes ``fanout.txt``, which counts the loads of each register
output through buffers and inverters. A register with more than about 1,000
loads puts one net across a large part of the die, so it is copied beside its
loads, or its loads are taken away where they only saved power. The table
lists every register that had more than 1,000 loads in the first runs of
``make synth`` and ``make synth-hard`` (decoder RTL of commit ef963aa, with
the frame store's networks part way through their rework) and its loads in
the runs of commits 216b222 and 75f57d5 at 1876 ps.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 39

   * - Register
     - First run, soft / hard
     - Commit 216b222, soft / hard
     - Commit 75f57d5, soft / hard
     - Fix or reason
   * - ``u_ingress.stage_slot_reg`` (8 bits)
     - 4,096 / 1,024 each
     - below 500
     - below 500
     - The slot enables of the staging register are copied for each of 16
       slices of the beat (``g_copy[*].slot_reg``).
   * - ``u_ingress.u_scale`` ``first_reg``, ``second_reg``, ``third_reg``
     - 2,563 to 3,097 / none
     - below 500
     - below 500
     - The scale shifts are copied for each group of 16 LLRs
       (``g_copy[*]``). With one copy for 32 LLRs the path from a copy
       through the sum to ``sum_over_reg`` still missed by 36.4 ps at
       1782 ps.
   * - ``u_egress.check_buffer_reg``
     - 8,296 / 8,377
     - 517 / 528 at most
     - 528 / 521 at most
     - The stripe buffer select is copied for each of the 16 rows of the
       check (``g_check_row[*].select_reg``). The original only releases the
       buffers.
   * - ``u_engine.g_lane[0].u_lane.u_sabm.out_valid_reg``
     - 8,720 / 4,365
     - below 500
     - below 500
     - Synthesis joins the equal valid registers of the 16 lanes. The loads
       were the load enables of the frame store's write-back data, which now
       loads every cycle.
   * - ``u_sched.count_valid_reg``
     - 8,204 / 4,115
     - below 500
     - below 500
     - Joined with the write network's valid register of the same cycle, with
       the same loads as above.
   * - ``u_ingress.ch_wr_valid_reg``
     - 16,404 / 4,108
     - below 500
     - below 500
     - The loads were the load enables of the frame store's channel data
       registers, which now load every cycle.
   * - ``u_ingress.ch_wr_stripe_reg`` (4 bits)
     - 32,781 to 49,104 / 8,204 to 12,308
     - 32,777 to 49,120 / 8,208 to 12,296
     - below 500
     - Ingress loads a copy for each bank in the same cycle
       (``g_bank[*].stripe_copy_reg``), and the write rotator takes one
       amount a bank at ``ch_wr_stripe``. The original now serves only the
       fill completion.
   * - ``u_fbuf.u_rd.out_tag_reg`` bits 11 to 16 (first flag and weight)
     - 10,384 to 23,616 / 8,192 (bit 11)
     - 9,616 to 23,744 / 8,192 (bit 11)
     - below 500
     - The output stage of the read network registers the lane controls
       once for each lane (``g_lane_controls[*].out_lane_reg``), and each
       lane takes its own copy at ``eng_in_lane``.
   * - Frame-store network controls (``select_tag_reg``,
       ``rotate_valid_reg``, ``ram_valid_reg``, ``select_valid_reg``,
       ``tile_stripe_reg``, ``eg_select_stripe_reg``,
       ``eg_select_valid_reg``, ``eg_ram_valid_reg``)
     - 4,100 to 73,490 / 4,100 to 24,515
     - 768 at most
     - 768 at most
     - Copied for each slice of 256 bits of a bank word (see Frame-store
       networks below).

Three registers still have more than 1,000 loads at commit 75f57d5. The
loads below are those of the runs at 1876 ps. The 1782 ps runs give the same
registers, with up to 1,508 loads on a weight bit. Only the snapshot take
starts the worst path to any endpoint in ``paths.txt``, and only in the
hard build.

.. list-table::
   :header-rows: 1
   :widths: 24 14 30 32

   * - Register
     - Loads, soft / hard
     - Loads
     - Reason
   * - ``u_ingress.g_bank[*].stripe_copy_reg`` (4 bits a bank)
     - 2,053 to 3,082 / 517 to 777
     - The selects of one level of the write rotator (``mgw_fbuf_rot.v``)
       at the bank's word position, two or three pins for each of the 1,024
       bits of a soft channel word (256 in the hard build). Bit 0 has the
       fewest. Through the rotator they reach the ingress data registers
       ``u_fbuf.u_wr.ch_data_reg``.
     - The RTL gives the whole bank word one copy, and a soft word is four
       slices of 256 bits. A copy for each slice, as the write-back has
       (``tile_stripe_copy_reg``, 768 at most), would need a rotator a
       slice and four amounts a bank at ``ch_wr_stripe``.
   * - ``u_fbuf.u_rd.g_lane_controls[*].out_lane_reg`` bits 4 and 5 (weight
       bits 3 and 4)
     - 1,071 and 1,491 / not present
     - The weight input of one lane, which reaches the magnitude registers
       of all 256 positions (``g_soft_in.mag_reg``) and ``y_reg`` of that
       lane's ``mgw_sabm``.
     - The lane takes one weight at its port and uses it in its first
       stage, so fewer loads need a weight port for each group of positions
       or a register inside the lane, which would change its 10 cycles. The
       other bits of the copies have 512 to 813 loads.
   * - ``u_mon.u_counters.snap_take_reg``
     - 1,080 / 1,079
     - The load enables of the snapshot of all 22 counters (1,056 bits of
       ``g_counter[*].snap_reg``).
     - Every load is inside the monitor, which is laid out as a block of its
       own, so the net does not cross the die. The four counters of the
       six-iteration mode raised it from 882 loads (hard build, commit
       216b222). Its worst path meets by +698.0 ps (hard, 1876 ps).

Below 1,000 loads, the slice copies of the frame-store networks (768 at
most), the egress select copies and the lanes' thresholds (``thresh_reg``,
512) remain. The count adds under a minute to a run.

Frame-store networks
--------------------

Each stage of the frame store's read and write networks holds one word of
every bank, and the stage's valid bit, set, stripe and column flag enable or
select every register and mux of that word. Up to commit 69bff43 one register
held each of them for all 16 banks, so one net reached every register of the
stage across the whole store. Each slice of 256 bits of a bank word now has
its own copy of these controls, marked ``(* keep *)``, and the netlists keep
every copy. The write networks' data registers load on every cycle, because
a RAM takes them only together with a registered write enable.

At commit 75f57d5 a control net that crosses the store loads only one
register for each bank or lane:

* Each bank of the read network registers the engine and egress requests a
  cycle ahead of the RAM, from ``rd_next_valid``, ``rd_next_tag``,
  ``eg_rd_valid``, ``eg_rd_set`` and ``eg_rd_stripe`` (``bank_valid_reg``,
  ``bank_set_reg``, ``bank_stripe_reg``, ``bank_column_reg`` and the
  ``eg_bank_`` registers). Each slice (``mgw_fbuf_rd_slice.v``) loads its
  first copy from these registers and every later copy from the stage
  before it in the same slice. The egress copies are passed down the bank
  in the same way.
* Each bank registers its own copy of ``rst_n`` (``bank_rst_n_reg``) in the
  read network, the RAM controls and the write network, and resets its
  copies and RAM controls from it. Because these leave reset a cycle after
  ``rst_n`` rises, the store takes no request in that cycle, and the
  write-back valid is held low for it. The requests are masked with
  ``rst_n`` before they fan out, so that a request made in the first cycle
  of reset never reaches a RAM.
* The output stage registers the lane controls (first flag, weight,
  threshold and veto enable) once for each lane
  (``g_lane_controls[*].out_lane_reg``), and the engine hands each lane its
  own copy at ``eng_in_lane``.
* Ingress registers a copy of the stripe for each bank
  (``g_bank[*].stripe_copy_reg``) in the same cycle as
  ``ch_wr_stripe_reg``, and the write rotator takes one amount a bank.

The latency and the cycles of the read, lane and write paths are unchanged.
In the full-size runs of commit 75f57d5 the worst netlist paths into the
frame store start at the egress queue's ``head_reg`` (to ``st_en_reg`` and
``st_addr_reg``, +183.7 ps hard and +260.2 ps soft at 1876 ps) and at
``rst_n`` through the request masks and the set decode (+271.1 ps soft at
1782 ps). The only paths in ``paths.txt`` that start inside the store run
from the read network's ``out_valid_reg`` to the lanes' clock gates
(+657.0 ps, hard, 1876 ps).

Earlier, the networks were synthesized alone with ``make synth-soft
SYNTH_TOP=mgw_fbuf_rd`` and ``SYNTH_TOP=mgw_fbuf_wr`` (the RTL of commit
69bff43 through ``SYNTH_LIST``). They were not synthesized alone at commit
75f57d5. Loads are counted through buffers and inverters, as ``fanout.txt``
gives them, and both netlists of each network meet the clock.

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 30 15

   * - Network
     - RTL commit
     - Cells
     - Most loads on one register
     - Registers with 500 loads or more
   * - Read (``mgw_fbuf_rd``)
     - 69bff43
     - 382,206
     - 73,669 (``select_tag_reg[4]``)
     - 11
   * - Read (``mgw_fbuf_rd``)
     - 184aea2
     - 391,263
     - 768 (stripe copies)
     - 447
   * - Write (``mgw_fbuf_wr``)
     - 69bff43
     - 181,530
     - 24,374 (``tile_stripe_reg[1]``)
     - 4
   * - Write (``mgw_fbuf_wr``)
     - 184aea2
     - 173,901
     - 768 (stripe copies)
     - 128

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
     - Cells of the design, of every symbol unit and of the 24 slices, and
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

The demapper holds its 96 symbol units in 24 slices of four, each slice with
its own table copy. The figures below are from the RTL of commit 8e52937, with
``make synth-demap SYNTH_THREADS=3`` and ``make synth-demap-hard
SYNTH_THREADS=3``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Soft build (``make synth-demap``)
     - Hard build (``make synth-demap-hard``)
   * - Cells
     - 3,054,067
     - 2,608,232
   * - Registers
     - 297,268
     - 235,526
   * - Area (um²)
     - 420,300
     - 366,489
   * - Cells of one symbol unit (target at most 30,000)
     - 27,054
     - 23,390 to 23,461
   * - Cells of the 24 slices
     - 2,815,200, of which 218,016 outside the units
     - 2,467,392, of which 218,568 outside the units
   * - Cells outside the slices
     - 238,867
     - 140,840
   * - Worst slack, estimate (ps)
     - -99
     - -36
   * - Worst slack, netlist (ps)
     - -140.1
     - -104.6
   * - Total negative slack, netlist (ps)
     - -292.8
     - -104.6
   * - Failing endpoints, netlist
     - 4
     - 1
   * - Peak memory
     - 4.5 GB
     - 4.0 GB

The symbol unit meets its cap in both builds, but neither build meets the
clock (see the failing paths below). Before these changes (commit 39c7e61) a
unit had 45,868 cells and the whole demapper 4,752,670 in the soft build, and
39,003 and 4,017,583 in the hard build. One round of changes to the unit
brought it under the cap, and the later runs changed the gearboxes only.

* The specification now cuts the five low bits of every product magnitude and
  the six low bits of every energy (see Demapping in ``interface.rst``). The
  selections, the carry-save sums, the metric registers and the minima all
  narrow with the products, from 13 to 8 bits and from 18 to 12 bits. The
  cut was chosen with a copy of the reference model in the loss program of
  ``make ber-dm`` before it was specified. A cut of four bits cost nothing
  measurable, and five bits cost 0.06 dB (PM-8QAM) and 0.05 dB
  (ring-switched format) more than the exact demapper. Four bits left a unit
  at 31,768 cells in a synthesized slice, over the cap. The loss of the
  specified demapper is given in ``ber.rst``.
* The table is decoded once in ``mgw_demap`` into a one-hot pick per table
  entry and dimension, which every table copy holds (2,304 bits), so the
  units select a product with an AND-OR of eight terms and no decoder.
* Each metric is added in one stage, and the minima use plain compares,
  because the narrower metrics leave the time for both.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 18 36

   * - Run
     - RTL commit
     - Cells of a unit
     - Cells of the demapper
     - Worst slack, netlist (ps)
   * - Soft, before
     - 39c7e61
     - 45,868
     - 4,752,670
     - +29.1
   * - Soft, round 1
     - c522521
     - 27,076
     - 3,012,048
     - -43.9, output gearbox
   * - Soft
     - fd31daf
     - 27,103
     - 3,012,275
     - -165.1, input gearbox
   * - Soft
     - b1b52e7
     - 27,054
     - 3,032,029
     - -222.7, input gearbox
   * - Soft
     - ebb566e
     - 27,054
     - 3,064,701
     - -69.5, input gearbox
   * - Soft, final
     - 8e52937
     - 27,054
     - 3,054,067
     - -140.1, input ready
   * - Hard, before
     - 39c7e61
     - 39,003
     - 4,017,583
     - -551.7, table copies
   * - Hard
     - fd31daf
     - 23,382 to 23,457
     - 2,584,048
     - -98.6, output gearbox
   * - Hard
     - b1b52e7
     - 23,388 to 23,448
     - 2,584,720
     - -276.5, input gearbox
   * - Hard
     - ebb566e
     - 23,383 to 23,454
     - 2,619,262
     - -359.0, input ready
   * - Hard, final
     - 8e52937
     - 23,390 to 23,461
     - 2,608,232
     - -104.6, input ready

Every table-copy load enable now comes from registers only. The input
gearbox flags a complete first word at its head one cycle ahead from its own
next state (``head_first_reg``), and the copies load on that flag. The flag
also rises at edges that load no word, which is harmless because stage 0
then takes no word. The latency is unchanged (``make top
TEST=dm_line_rate SEED=937``, 14 cycles, and ``SEED=938 VARIANT=hard``, 12
cycles). In the hard build the magnitude registers of the copies, which
failed by -551.7 ps at commit 39c7e61, met by +61.9 ps from
``head_first_reg`` at fd31daf, and no table-copy register fails in any run
above.

The failing endpoints of each run are on the gearboxes and one unit border.

.. list-table::
   :header-rows: 1
   :widths: 16 24 24 36

   * - Run
     - Start
     - End
     - Worst (ps) and endpoints
   * - Soft, c522521
     - ``m_axis_llr_tready``
     - Output gearbox ``slot_reg``
     - -43.9 at 356
   * - Hard, fd31daf
     - ``m_axis_llr_tready``
     - Output gearbox ``slot_reg``
     - -98.6 at 125
   * - Soft, fd31daf
     - ``s_axis_sym_tvalid``
     - Input gearbox ``slot_reg``
     - -165.1 at 3,391
   * - Soft, b1b52e7
     - ``rst_n``
     - Input gearbox ``slot_reg``
     - -222.7 at 6,249, and ``u_in/tready_reg`` at -142.0
   * - Hard, b1b52e7
     - ``s_axis_sym_tvalid``
     - Input gearbox ``slot_reg``
     - -276.5 at 8,924
   * - Hard, fd31daf and b1b52e7
     - Input gearbox ``word_reg``
     - Unit stage 1, ``product_reg``
     - -60.1 at 48, then -18.5 at 36
   * - Soft, ebb566e
     - Input gearbox ``index_reg``
     - Input gearbox ``slot_reg``
     - -69.5 at 154, and ``u_in/tready_reg`` at -54.1 from
       ``s_axis_sym_tvalid``
   * - Hard, ebb566e
     - ``s_axis_sym_tvalid``
     - ``u_in/tready_reg``
     - -359.0, and ``head_first_reg`` at -26.1 and ``old_reg`` at -11.1
   * - Soft, 8e52937
     - ``s_axis_sym_tvalid``
     - ``u_in/tready_reg``
     - -140.1, and ``base_go_reg`` at -92.8 to -12.7
   * - Hard, 8e52937
     - ``s_axis_sym_tvalid``
     - ``u_in/tready_reg``
     - -104.6, the only failing endpoint

The output ready reaches every slot of the output gearbox through its shift.
Synthesis folded the shift into the placement of the slots and drove it
through AND gates of 65 to 130 loads. Commit d067efb forms both outcomes of
the shift from registers, and commit b1b52e7 keeps the shift and both
outcomes as nets of their own, so that the shift stays the last select. No
output-gearbox register fails in either build at b1b52e7.

Up to b1b52e7 the input gearbox placed each accepted beat by a select that
followed the handshake (``s_axis_sym_tvalid``, ``rst_n``) and the
resynchronisation test (``s_axis_sym_tuser``). That select reached its
12,288 slot bits through inverters that synthesis left at 29 to 119 loads
(slews of 390 to 514 ps). Its RTL was the same in all runs up to b1b52e7,
and it met at c522521. The same rewrite as in the output gearbox was tried
and timed on ``mgw_dm_in`` alone, where it made the path worse (-128.1 ps
against +125.3 ps), so it was not kept.

Commit ebb566e places every offered beat behind the fill whether or not it
is taken, because slots past the fill hold nothing. At a flush the slots
hold and the beat is placed at ``old_reg``, so both places come from
registers and the flush is only the last select of every slot bit. The
gearbox also takes the beat's events without ``rst_n``, because its state is
reset with the rest, and the word register loads on every take, because
stage 0 is not valid after a take that loads no word. No input port then
reached the placement. The worst soft path moved to the take itself, from
``index_reg`` through the fill compare to the place of the beat. In the hard
build every slot met, but the ready failed. Synthesis drives the flush
through a buffer tree of about 700 ps, and the prediction of the ready hung
behind it.

Commit 8e52937 takes the take, the short-word flag and the place of the beat
from registers. They are predicted one edge ahead for each of the four
outcomes of the beat (taken or not, flush or not), and the handshake and the
flush only pick one. The ready and the first-word flag are predicted in the
same way. Note that the registered take relies on ``advance`` being
``advance_next`` registered, as the output stage drives it, and the bound
checker asserts this. Every slot bit meets in both builds. The ready and the
predicted place still fail from ``s_axis_sym_tvalid``, because synthesis
merges the pick back into the adders of the four outcomes, and the path
then runs through them. Keeping the four outcomes as nets of their own, as
the output gearbox keeps its shift, was not tried. The latency is unchanged
(``make top TEST=dm_line_rate SEED=937``, 14 cycles, and ``SEED=938
VARIANT=hard``, 12 cycles).

The hard build's path into ``product_reg`` crosses the border of the symbol
unit, which synthesis leaves unbuffered. The unit alone meets it by +83.5 ps
with 30% of the period at its port, and it met in both builds at ebb566e and
8e52937.

Earlier runs
~~~~~~~~~~~~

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
     - The copies now load on a register of the input gearbox alone.
   * - Register file, ``act_tab_reg``
     - Register file, ``energy_reg``
     - -415.9
     - The magnitudes are squared as a commit is applied, so that the
       energy stage only selects and adds.
   * - Table copy, ``u_table/tab_reg``
     - Unit stage 1, ``metric_reg``
     - -180.8
     - Four units a table copy instead of eight halves the fan-out of a
       table bit, and the copies hold one-hot picks.

A second run (commit 5389ae9) still failed by -70.2 ps, from ``paddr`` to
``prdata`` through the register file's read selection and on the squares of
the magnitudes. Commit 39c7e61 decoded the register pages side by side and
summed each square as a balanced tree, and its soft run met (+29.1 ps in the
netlist, 4,752,670 cells). Its hard run failed by -551.7 ps at 5,028
endpoints, 4,608 of them the magnitude registers of the table copies, on the
path from ``s_axis_sym_tuser`` through the resynchronisation test to their
load enable.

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
   * - Reset from x and one group, soft netlist (3,054,067 cells)
     - ``make gate-demap``
     - 8e52937
     - pass, 196,608 LLRs and 43,292 saturations as the model gives
   * - Reset from x and one group, hard netlist (2,608,232 cells)
     - ``make gate-demap-hard``
     - 8e52937
     - pass, 196,608 label bits as the model gives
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
