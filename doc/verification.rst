Verification
============

The decoder is verified at the top level by one SystemVerilog testbench,
``tb`` in ``dv/tb``, that drives ``mgw_top`` through its ports only. Every
expected value comes from the C reference model in ``dv/model``, called over
DPI-C, or from rules of the specification that the testbench implements
itself. Unit testbenches in ``dv/unit`` cover the hardest units on their own.

Testbench
---------

The testbench is built from plain classes, without a methodology library.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Function
   * - Source
     - Sends frames on ``s_axis_llr`` with gaps between frames and up to
       ``G`` idle cycles inside them. It can also send malformed frames: an
       early or missing ``tlast``, a frame cut short by the next start of
       frame, a one-beat frame, beats outside a frame and frames that stop.
   * - Sink
     - Drives ``m_axis_info_tready`` always high, randomly, in bursts of
       stalls, or held low by the test.
   * - APB master
     - Performs one transfer at a time and reads all counters through a
       snapshot.
   * - Reference monitor
     - Samples both streams and the APB bus on every edge. It keeps its own
       copy of the register file (shadow, active, commit pending), applies
       the framing rules to the accepted beats, numbers every accepted start
       of frame, and calls ``mgw_model_decode`` for each complete frame with
       the configuration taken at its start of frame.
   * - Scoreboard
     - Matches each output frame to the oldest outstanding frame with the
       sequence number in its status word. The status word and all 57,121
       information bits must equal the model's. A frame skipped over is
       counted as missing and must be accounted for by the drop counters.
   * - Latency monitor
     - Measures the cycles from the start-of-frame handshake to the first
       cycle in which the frame's first beat is valid. The figure must be
       exactly 440 whenever egress had finished the previous frame by the
       time the frame fell due, and never less otherwise.
   * - Assertions
     - Concurrent assertions check AXI4-Stream stability on
       ``m_axis_info`` under backpressure, the ready and valid levels around
       ``rst_n``, ``pready`` and known APB read data.
   * - Watchdog
     - Ends the test with ``$fatal`` when it runs past the test's cycle
       bound.
   * - Coverage
     - Covergroups sample the test plan's cover points: the configuration
       cross (N, window and early stop), halves run, the early-stop and
       uncorrectable flags and exact latency for every output frame, the idle
       cycles inside each frame and its slot phase counted from the release
       of ``rst_n``, and each kind of framing error. The simulator prints
       their figures at the end of a test.

The monitor also checks every beat of ``m_axis_info``: ``tuser[0]`` on beat 0
only, ``tuser[1]`` on beats 0 to 118, a zero status field before beat 119,
``tlast`` on beat 119 only and a zero upper row on beat 119. APB reads of the
configuration, identity and enable registers are compared with the
reference register file. Reads of ``COMMIT`` and the active copies are
compared only when no start of frame or register write happened in the two
cycles before.

After a test drains, the counter changes since the last baseline are compared
with what the monitor saw:

* ``FRAMING_ERR`` equals the framing errors of the reference framing rules.
* ``FRAMES_OUT`` equals the frames received, and ``UNCORRECTABLE`` the frames
  whose status has bit 30 set.
* ``DROP_SOF`` plus ``DROP_DECODE`` equals the missing frames, and
  ``FRAMES_IN`` equals the complete frames less ``DROP_SOF``.
* ``CORR_ONES``, ``CORR_ZEROS``, ``FAIL_ITER1..4`` and ``VETO_ITER1..4``
  equal the sums of the model's results over the frames received.

Running tests
-------------

Each top-level test is a line of ``dv/tests/tests.txt`` with its name, its
seed and, for the hard build, the word ``hard``. ``make test`` runs them all.
You run one test with:

.. code-block:: sh

   make top TEST=slot_phase SEED=83
   make top TEST=hard_smoke SEED=301 VARIANT=hard

The testbench takes the test name from ``+TEST`` and reseeds its random
numbers from ``+SEED`` when given. A test prints its progress and ends with
``PASS <name>``, or stops at the first failure with ``$fatal``.

The same testbench builds with Verilator for line and branch coverage, with
the model's C file on the command line:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -f dv/tb/tb.f \
     dv/model/mgw_model.c -LDFLAGS -lm --top-module tb
   obj_dir/Vtb +TEST=smoke +SEED=1

Verilator takes every construct of the testbench. Built against a small
stand-in for the design, the build takes about five minutes, because it
unrolls the DPI-C copies of the 65,536-entry frame arrays. For the same
reason, whole information arrays are compared in loops rather than with one
equality. Built against the full design, the build had not finished after
an hour on two jobs, so no test has yet run in Verilator on the design.

Add ``+VERBOSE`` to print every frame as the monitor completes, matches or
aborts it.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Cover points
   * - ``smoke``
     - One low-noise frame decodes to the information that was sent.
     - Default configuration
   * - ``waterfall_awgn``
     - Random frames on binary-input AWGN at five Eb/N0 values from 4.0 to
       5.2 dB, with gaps and random backpressure. Prints frames,
       uncorrectable frames and bit error rate per point.
     - Correctable and uncorrectable frames, backpressure
   * - ``waterfall_qam``
     - The same on PM-16QAM from 7.8 to 9.0 dB.
     - As above
   * - ``config_mix``
     - Every combination of N = 1 to 4, window 0 to 4 and early stop on and
       off, changed by a commit written during the frame before.
     - N x l x early stop
   * - ``iter_mix``
     - Frames of one to three iterations or with early stop, interleaved
       with four-iteration frames (review case 2).
     - Skipped halves next to full frames
   * - ``weight_index``
     - Four distinct weights per frame, so that a weight taken from the
       wrong half-iteration changes the output (review case 9).
     - Rising, falling and mixed weights
   * - ``early_stop_equiv``
     - The same frames with early stop on and off give identical decisions,
       status apart from halves and the early flag, and latency (review
       case 3).
     - Stops after different halves
   * - ``early_stop_weight``
     - The review's case (l = 4, w = 2, T = (8,4,4,4), one error with
       L = -7), then falling and mixed weights, on and off.
     - Weight rule holding a stop back
   * - ``corner_ties_zero``
     - The stored-value rule of the model for every input at five scales,
       then frames with equal magnitudes, magnitudes 0 to 2, inputs -32 and
       0, and negative zeros from scales down to 0x01.
     - Ties, zero magnitude, negative zero
   * - ``corner_hr_miscorrect``
     - A row with four weak errors on the support of a weight-6 codeword
       whose other two positions are reliable. ``VETO_ITER1`` rises inside
       the window and stays at zero with l = 0.
     - Veto of attempt A
   * - ``corner_parity_column``
     - Errors only in column 255, weak (output must equal the sent
       information) and strong (model only).
     - Extended parity decode
   * - ``corner_weight_write``
     - Weight writes and commits whose access lands from one cycle before to
       four cycles after a start-of-frame handshake.
     - Write on the start-of-frame edge
   * - ``sets_full_stall``
     - Egress stalls of 50 to 1200 cycles at full input rate. Frames leave in
       order and once, drops are counted, and after recovery six frames
       leave at 440 cycles (review case 6).
     - Both drop kinds, recovery
   * - ``inv_codeword_success``
     - Model lane results on rows of a product codeword with up to four
       errors: every success is a codeword by the testbench's own syndromes.
       Frames well above threshold decode to what was sent.
     - Successful and failed lanes
   * - ``inv_hr_window``
     - Model lane results keep every position with abs(SR) >= T inside the
       window. Frames with w = 1, T = 2 and l = N = 4 keep the channel sign
       of every information bit with abs(L) >= 3.
     - Reliable positions held
   * - ``inv_order_latency``
     - Random gaps, idle cycles, both channels, configuration commits and
       bursty backpressure. Order, uniqueness and latency.
     - Exact and delayed latency, drops
   * - ``inv_codeword_frame``
     - Codeword frames with magnitudes from 0 to 32 and scales down to 0x01
       leave unchanged, with no failure and no uncorrectable flag.
     - All-zero magnitudes
   * - ``reset_rst_n``
     - ``rst_n`` alone when idle keeps registers and counters. In mid-traffic
       it discards the frames in flight. A start of frame and an APB read in
       the first cycle after release are served, and sequence numbers
       restart at 0.
     - Reset during input and output
   * - ``reset_presetn``
     - ``presetn`` alone resets registers and counters. In mid-traffic every
       frame still leaves, each with the configuration it started with. An
       APB access and a start of frame in the first cycle after release are
       served.
     - Reset during decoding
   * - ``reset_mid_output``
     - ``rst_n`` at output beat 60. The cut frame never resumes, and the next
       frame starts with ``tuser[0]`` (review case 12).
     - Reset in mid-output
   * - ``framing_errors``
     - Early and missing ``tlast``, a frame cut by a start of frame, exactly
       G and G + 1 idle cycles, a one-beat frame, stray beats and a frame
       that stops. The framing interrupt is raised and cleared.
     - Every framing rule
   * - ``early_sof``
     - Start of frame on beats 1, 64, 127 and random beats (review case 13).
     - Cut position
   * - ``idle_overrun``
     - G idle cycles accepted and G + 1 aborted, at the start, middle and end
       of a frame (review case 1).
     - Idle position
   * - ``drop_order``
     - An egress stall at beat 5 of a frame causes drops at start of frame and
       at decode start. Frames after the drops leave in order (review case
       10), and the drop interrupt bit is set.
     - DROP_SOF, DROP_DECODE
   * - ``corr_counts``
     - Corrected-bit counters equal the model's last-half counts (review case
       11).
     - Nonzero ones and zeros
   * - ``latency_gaps``
     - Frames with 0 to G idle cycles inside and random gaps between all
       leave after exactly the same latency, at most 448. One frame with
       G + 1 idle cycles is aborted and counted (review case 1).
     - Idle count 0 to 16
   * - ``reg_reduce``
     - Scale and weight writes of 0x13, 0xFF and 0x00 read back with their
       three most significant one bits, and a frame decodes with them
       (review case 4).
     - Reduction
   * - ``slot_phase``
     - Start of frame swept over all 16 cycles of a slot, in steps of one and
       of three cycles (review case 5).
     - Slot phase 0 to 15
   * - ``last_half_miscorrect``
     - Four errors in one column, each vetoed in its row, miscorrect the
       column in the last half. The model reports no failure and an
       uncorrectable frame, and the output matches it. Random frames near
       threshold follow (review case 8).
     - Row check at egress
   * - ``regs``
     - Identity, reset values, clamps, byte strobes, read-only and unmapped
       addresses, commit pending, active copies and the interrupt level.
     - Register map
   * - ``target_throughput``
     - Target measurement, see below.
     - Full rate
   * - ``target_latency``
     - Target measurement, see below.
     - Idle count 0 to 16
   * - ``hard_smoke``
     - One low-noise frame in the hard build.
     - Hard build
   * - ``hard_random``
     - Random frames, gaps, commits and backpressure in the hard build.
     - Hard build
   * - ``soak``
     - Twelve epochs of 25 frames that mix random register writes and
       commits with extreme values, every kind of framing error, egress
       stalls of 1 to 1500 cycles, random backpressure and one ``rst_n`` or
       ``presetn`` pulse in some epochs. Each epoch ends with every counter
       checked against the limits that the frames seen allow, the sticky
       interrupt bits and the ``irq`` level.
     - Drops, resets and errors together
   * - ``hard_soak``
     - The same soak, ten epochs, in the hard build.
     - Hard build
   * - ``extreme_b2b``
     - Back-to-back frames that each take a new commit, with weights 0 and
       28, thresholds 0 and 63, window 0 and 4, one and four iterations and
       early stop on and off. ``tready`` must stay high with no drop.
     - Extreme settings at full rate
   * - ``sof_first_cycle``
     - A start of frame held through ``rst_n`` is accepted in the first
       cycle after release with sequence number 0, when idle and in
       mid-traffic.
     - First cycle after reset
   * - ``info_ready_edges``
     - Back-to-back frames with ``m_axis_info_tready`` low for one to four
       cycles around each first beat and for up to ten cycles around every
       other last beat, across the next frame's launch.
     - Delayed and exact latency
   * - ``framing_edges``
     - Frames cut at beats 1 and 127, the idle allowance used on
       back-to-back frames, a start of frame on the deadline cycle and one
       and two cycles after it, and a one-beat frame that cuts a frame. Each
       section checks its own counts.
     - Deadline and double errors
   * - ``inv_codeword_every_cfg``
     - Codeword frames with random magnitudes under extreme and random
       configurations, one commit per frame. Every frame leaves unchanged
       with no failure and no uncorrectable flag.
     - Invariant 4 over configurations
   * - ``hard_codeword_every_cfg``
     - The same in the hard build.
     - Hard build
   * - ``seq_wrap``
     - 65,534 one-beat frames, then four frames whose status words carry
       sequence numbers 65534, 65535, 0 and 1.
     - Sequence number wrap
   * - ``regs_strobes``
     - Unaligned addresses, snapshot registers at zero before the first
       snapshot, and SNAPSHOT, COMMIT and IRQ_STATUS writes without
       ``pstrb[0]``.
     - Strobes and alignment

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Measured by
     - Figure printed
   * - Ingress ``tready`` never falls across 64 back-to-back frames with
       egress ready and four iterations
     - ``make top TEST=target_throughput SEED=201`` (part of ``make test``)
     - Cycles for 64 frames, and that ``tready`` stayed high with no drop
   * - Latency from start of frame to the first information row identical for
       every frame and at most 448 cycles
     - ``make top TEST=target_latency SEED=202`` (part of ``make test``)
     - The latency, which must be the same for every frame
   * - At most 0.2 dB loss against floating-point SABM-SR at post-FEC BER
       1e-4
     - ``make ber``, on the model alone
     - BER curves of the bit-exact and floating-point decoders

Known issues
------------

* Review case 7 (encoder reset in mid-frame) has no test, because the
  encoder is not built and ``mgw_top`` has no encoder ports yet.
* The counter-saturated interrupt and the saturation of the 48-bit counters
  are not tested at the top level, because reaching 2^48 events takes far
  too long in simulation. The register testbench (``tb_regs``) tests them by
  placing counter values directly into the monitor.
* The encoder's framing rules (an early start of frame opens the next frame)
  are specified but have no test, because the encoder is not built.
* Line and branch coverage is not measured yet. The top-level testbench has
  been built with Verilator only against a stand-in for the design, and the
  Verilator builds of the lane and frame store testbenches take more than
  seven minutes, which is too slow for the suite as it stands.
* Synthesis lint warns that the clock-gated stage registers of the lane and
  the frame store read path are enabled by registers of the same edge and
  may race in simulation. Both simulators give the same results as the
  model, and the clock-gate checker finds the enable latch stable while the
  clock is high, but no gate-level simulation has been run.
* The whole design has not been laid out, and no equivalence check of a
  netlist has been run. Synthesis meets the clock only by its estimate of the
  layout (``make synth``, worst slack +0.9 ps soft and +7.2 ps hard). As
  written, before buffering, the soft netlist misses by 1104 ps on the
  high-fan-out enables of the 384 RAM macros (see doc/synthesis.rst).
* The behaviour of the RAM macro's read port while it is not enabled (the
  wrapper assumes it holds its last data) is taken from no model, because the
  PDK's macros come without one.
* With the default weights the early stop rarely fires near the decoding
  threshold (7.98 to 8 halves on average at 4.3 to 4.55 dB Eb/N0), because a
  stored channel value above the weight flips its bit back in every half.
  This limits the power saving of the early stop, not its correctness.
* The channel generators of the model use the C library's ``log`` and
  ``cos``, so the exact LLRs of a seed may differ on another C library.
