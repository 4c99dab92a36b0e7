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
       exactly 441 whenever egress had finished the previous frame by the
       time the frame fell due, and never less otherwise.
   * - Assertions
     - The port checkers ``mgw_apb_chk`` and ``mgw_axis_chk``
       (``dv/checkers/mgw_port_chk.sv``), which the demapper's testbench
       shares, check the APB phases and the hold of address and data while
       ``pready`` is low, ``pready`` against ``presetn``, no transfer in
       reset, ``pslverr`` only at the end of an access and known read data.
       On each of the four streams they check that a beat is held unchanged
       until taken, also across the edge that first samples ``rst_n`` low
       when the design drives it, the ready or valid level after ``rst_n``
       was sampled low, and known flags and beats. The testbench also
       checks that ``s_axis_llr_tready`` stays high outside reset.
   * - Encoder source and sink
     - Send 120-beat information frames on ``s_axis_enc`` with random gaps
       and the malformed frames of every encoder framing case, and drive
       ``m_axis_enc_tready`` high, randomly, in bursts of stalls or low.
   * - Encoder reference monitor
     - Applies the encoder framing rules to the accepted input beats,
       completes cut frames with zero rows and calls
       ``mgw_enc_model_frame`` for every frame that starts.
   * - Encoder scoreboard
     - Compares every coded bit, ``tuser[0]`` and ``tlast`` of every output
       beat with the model, in input order. With syndrome checking on, every
       row and column must also be a codeword by the testbench's own
       GF(2^8) arithmetic. An information beat must appear exactly 3 cycles
       after its input handshake when the output was ready throughout, and
       with the output ready the cycles with ``s_axis_enc_tready`` low must
       equal those the framing rules give.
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
seed and, for the hard build, the word ``hard``. ``make test`` runs them all,
one a core, and ends with a line ``N passed, N failed``. The tests that took
the most CPU time in the last run in the same build folder start first. You run
one test with:

.. code-block:: sh

   make top TEST=slot_phase SEED=83
   make top TEST=hard_smoke SEED=301 VARIANT=hard

The testbench takes the test name from ``+TEST`` and reseeds its random
numbers from ``+SEED`` when given. A test prints its progress and ends with
``PASS <name>``, or stops at the first failure with ``$fatal``.

Every run of ``make top`` and ``make unit-<name>`` compiles its testbench
again. The simulator can share one compile between runs only for a testbench
without foreign code, and every testbench that calls the C model through
DPI-C is compiled per run. The compile takes about 6 s of CPU time for the
top-level testbench and 3 s for the demapper's, which is a small part of
most tests.

The same testbench and the unit testbenches also run in Verilator, which
measures line and branch coverage (see Coverage below). The C model takes
whole frames as open arrays (dv/model/mgw_model_dpi.c), because a
fixed-size DPI-C argument of 65,536 elements is copied element by element in
Verilator's generated code and made its build take hours.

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
       leave at 441 cycles (review case 6).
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
   * - ``enc_random``, ``enc_random_hard``
     - 40 encoder frames of random information (2, 50 and 98 percent ones)
       with random gaps, random, bursty and ready output, and about one
       malformed frame in five, in each build. Every coded bit, the latency
       rule, ENC_FRAMES and ENC_FRAMING_ERR.
     - Each encoder framing case, stalls at every beat
   * - ``enc_throughput``
     - 64 back-to-back encoder frames into a ready output.
       ``s_axis_enc_tready`` is low in exactly the 8 cycles after every beat
       119 and the frames take 8,192 cycles.
     - Back-to-back frames
   * - ``enc_codeword``
     - All-zero, all-one, diagonal, sparse, dense, random and cut frames.
       Every row and column of every output frame is a codeword by the
       testbench's syndromes, and every bit equals the model.
     - Zero-filled rows, weight extremes
   * - ``enc_framing``
     - Early ``tlast`` on beats 0, 1, 64 and 118, start of frame on beats 1,
       64 and 119, a start of frame with ``tlast`` that cuts a frame, beat
       119 without ``tlast``, and stray beats before any frame and after a
       complete frame, once with the output ready and once with stalls.
       Each section checks its outputs, ENC_FRAMING_ERR, ENC_FRAMES and
       IRQ_STATUS bit 4 with the ``irq`` level.
     - Every encoder framing rule
   * - ``enc_reset``
     - ``rst_n`` at encoder input beat 40 while the decoder carries traffic,
       an encoder start of frame and an APB access in the first cycle after
       release, then a reset at encoder output beat 60 (review case 7).
     - Reset during encoder input and output
   * - ``enc_reset_held``
     - ``rst_n`` while a cutting start of frame is held, during the parity
       beats (beat 127 taken on the reset edge counts as sent), while the
       output is stalled with a beat held, and before a one-beat frame from
       a cutting start of frame with ``tlast`` has gone out. No row of an
       abandoned frame appears after release, and the counters keep the
       framing errors counted before the reset (review case 16).
     - Reset with a held beat
   * - ``reset_pulse``
     - ``rst_n`` low for exactly one cycle in mid-traffic on both
       datapaths, during input, decoding and output, and once while both
       outputs hold a beat under backpressure. Every frame out is compared
       with the models, and after the pulses both datapaths carry new
       frames with all counters checked. Both builds run it.
     - One-cycle reset pulse
   * - ``enc_loopback``, ``enc_loopback_hard``
     - Encoder output into ``s_axis_llr`` without noise and on BI-AWGN at
       4.60 dB (soft) and 5.40 dB (hard). The decoded information equals the
       encoder input where the model decodes the frame, and the model's
       result otherwise.
     - Encoder and decoder together
   * - ``degree_cases``, ``hard_degree_cases``
     - Every row carries one planted case: no error, one error (also at
       positions 0, 254 and 255), two errors (one at 255), three weak errors
       that need the retry, three errors tied in magnitude with a clean
       position below or above them, four errors and zero magnitudes, with
       windows 1 and 2, back to back and alone.
     - Locator classes, ties, retry
   * - ``hidden_rows``, ``hard_hidden_rows``
     - A weight-six codeword is added to one row, or to two rows at the same
       columns, so the rows look clean and only the column decoders correct
       them with one or two flips a column. The model must stop after 3
       halves with the early flag set.
     - Early stop after two-flip corrections
   * - ``store_row_check_pairs``
     - Two columns 85 or 170 positions apart miscorrect in the last half, so
       every damaged row has two errors with S3 = 0 and even parity and only
       S1 marks it. The model must give no failure, the uncorrectable flag
       and both errors left in every information row.
     - Row check by S1 alone
   * - ``store_queue_status``
     - Frames of 2, 4, 6 and 8 halves in turn queue behind four output
       stalls of 200 to 300 cycles. At least 8 of 16 frames come out and at
       least 2 are delayed behind a stall.
     - Status of queued frames
   * - ``store_late_decode``
     - 32 four-iteration frames that each use the whole idle allowance, with
       the start-of-frame phase stepped through the slot and the output
       ready 60% of the time, so that decodes reach egress when they fall
       due while egress is busy.
     - Launch deadline under backpressure
   * - ``launch_deadline``
     - 32 frame pairs aligned to the 32-cycle channel period, the second of
       each using the whole idle allowance after a gap of 0 to 31 cycles, so
       a frame finishes decoding on its launch cycle. Every frame must leave
       after exactly 441 cycles.
     - Zero launch margin
   * - ``irq_sources``
     - Each interrupt source raised on its own (uncorrectable frames, an
       early ``tlast``, drops behind a stalled egress, a one-beat encoder
       frame), IRQ_STATUS compared after each step, then one enable bit at a
       time with the ``irq`` level, and one bit cleared with the others kept.
     - Interrupt sources one by one
   * - ``scale_saturation``, ``scale_rounding``
     - Scale and LLR pairs whose product lands exactly on the saturation
       limit, and on either side of a threshold after rounding. Each frame
       holds a forced row miscorrection, so a one-step error of the stored
       value changes the veto count.
     - Scaler saturation and rounding
   * - ``spec_lr_search``
     - Crafted rows put the least reliable bit at ties of about 20 positions,
       at positions 0, 254 and 255, at opposite-sign ties and at positive and
       negative zeros, so that attempt B succeeds only when the lowest index
       is chosen. Four noisy frames with small weights follow.
     - Lowest-index tie-break, zero magnitudes
   * - ``spec_thresholds``
     - Each threshold T_1 to T_4 one below, at and one above a value where
       the model's result changes on both sides, and the top of the range
       with w = 28 and T = 34, 35, 36 and 63.
     - Marking thresholds
   * - ``spec_veto_window``
     - Every combination of attempts A and B, decoded or vetoed, inside and
       outside the window, then one frame with windows 0 to 4. VETO_ITERk
       must be zero above the window and nonzero at its last iteration.
     - Veto window edges
   * - ``spec_scale_one_two``, ``spec_scale_three_even``,
       ``spec_scale_three_odd``
     - For scale 0 and every scale with one, two or three one bits, each raw
       LLR from -32 to 31 is probed against a rival of equal stored
       magnitude, so a rounding or saturation fault moves the least reliable
       pick.
     - Every legal scale
   * - ``spec_status``, both builds
     - Frames that run 2 to 8 halves, a frame in which every codeword fails,
       and information patterns that mark rows 0, 1, 237 and 238 and columns
       0 and 238, under random and burst backpressure. Every status field is
       checked by its rule.
     - Status fields, extraction boundaries
   * - ``spec_regs_monitor``
     - Reserved addresses, byte strobes, snapshot holding, commits and
       shadow writes from two cycles before to one after a start of frame, a
       commit taken by an aborted frame, a frame started during ``presetn``,
       the mask and clear rules of each interrupt bit, and transfers across
       both resets.
     - Register collisions at a frame boundary
   * - ``spec_iters_early``, both builds
     - Mixed frames with 1 to 4 iterations, early stop on and off, at every
       slot phase, must give equal decisions, status and latency. A row that
       swings between two codewords must run every half. In the hard build
       the results must not depend on the soft settings.
     - Iterations, early stop, slot phase

Six-iteration mode tests
~~~~~~~~~~~~~~~~~~~~~~~~

These tests run in both builds. The testbench follows the mode of every
frame from the registers it predicts, so the idle allowance, the latency and
the launch are checked by the frame's mode in every test. A predictor of the
frames the decoder holds gives each start of frame its fate (kept, dropped
for its mode, dropped for lack of a set). The traffic tests add a black-box
schedule predictor (``dv/tb/mgw_tb_sched_model.svh``) that follows the slot
starts, channels, frame sets, decode starts and launches from the ports and
the specification alone, and compares the surviving frames, by sequence
number, with the output and with FRAMES_IN, DROP_SOF, DROP_DECODE,
FRAMING_ERR and FRAMES_OUT. A case that the specification leaves to one
cycle either way is marked unsure, and the tests fail on one.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Cover points
   * - ``mode6_throughput``
     - 64 frames of six iterations with starts of frame 192 cycles apart,
       once with the beats back to back and once spread at two thirds of a
       beat a cycle: ``tready`` never falls, no drop, every frame exact at
       649 cycles.
     - Six iterations started, spread beats
   * - ``mode6_latency``
     - 24 frames with N = 1 to 6, early stop on and off, gaps inside frames
       up to the allowance of 96 and starts 192 to 260 cycles apart: every
       frame leaves after exactly 649 cycles (review case 25).
     - Idle allowance of the mode reached
   * - ``mode6_iters``
     - Every N from 1 to 6 against every window from 0 to 6 on random
       frames (the hard build every N with early stop off and on). Built
       frames then fail in iterations 5 and 6, with vetoes in the soft build,
       and stop early after each of halves 1 to 10. Each stop is sent again
       without early stop and must give the same decisions after all 2N
       halves, and once more with N = 6 and every later weight equal to the
       weight of the stop's half, which must still stop.
     - On every seed: ``iters_1_started_6`` to ``iters_6_started_6``,
       ``early_stop_half_1`` to ``early_stop_half_10``,
       ``fail_iter5_counted``, ``fail_iter6_counted``, and in the soft build
       ``veto_iter5_counted`` and ``veto_iter6_counted``
   * - ``mode6_early_weight``, soft build
     - Frames that rising weights stop early in the halves of each of w_1
       to w_5, sent with w_6 below every other weight: each must run all
       twelve halves.
     - Early stop held back by w_6
   * - ``mode6_smoke``
     - One low-noise frame with six iterations, decoded exactly at 649
       cycles. It is also the six-iteration smoke test of ``make gate``.
     - Default configuration of the mode
   * - ``mode6_stall``
     - Egress held for 120 cycles inside the first of eight six-iteration
       frames 192 cycles apart: the next frame waits for its predecessor's
       last beat, the others leave at 649 cycles, and nothing is dropped.
     - A six-iteration frame behind a stall
   * - ``mode6_writes``
     - A built frame for each of CTRL, SCALE, WEIGHTS, THRESH and ITER56.
       The register is written and committed during the frame's ingress,
       and the frame is sent again after the commit. The first copy must keep
       its result and the second must take the new configuration, whose
       result differs in the soft build. One register, drawn at random, is
       committed only during the ingress of a second copy, which must decode
       like the first. In the hard build only CTRL changes a result, and the other
       four registers are written to new values that must leave it alone.
       Random writes of all six registers follow while 16 frames are in
       flight, and every frame keeps the configuration of its start of frame.
     - On every seed: writes in flight of each register, and a commit one
       frame after its write
   * - ``ctrl_bytes``
     - CTRL written byte by byte with and without the mode bit, read back,
       ACT_CTRL after a commit and a decoded frame each time, including a
       byte-0 write that clears the mode bit after N = 6 (review case 23).
     - ``ctrl_clamp_four_iterations``, ``ctrl_clamp_six_iterations``
   * - ``mode_change``
     - A mode change each way by commit under line-rate traffic: the
       predicted drops by sequence number, order and latency of every frame
       that leaves, the first frame of the new mode exact, and a start of
       frame in the cycle in which the last old frame leaves (review case
       22).
     - ``mode_change_to_6``, ``mode_change_to_4``, ``drop_mode_of_4``,
       ``drop_mode_of_6``
   * - ``mode_change_stall``
     - A mode change with egress stalled and all four sets full, then
       recovery: drops for the mode, for lack of a set and at decode start.
     - ``mode_drop_info_stalled``
   * - ``mode6_presetn``
     - ``presetn`` in six-iteration traffic returns the configuration to the
       four-iteration reset values. Starts of frame are dropped until the
       last six-iteration frame has left, and the first four-iteration
       frame leaves after it at 441 cycles. An access and a start of frame
       in the first cycle after ``presetn`` ends (review case 22).
     - Mode drop after ``presetn``
   * - ``mode6_rst_n``
     - ``rst_n`` in six-iteration traffic, three times, with an access and a
       start of frame in the first cycle after it ends. The first frame
       after the reset runs in the mode of its configuration.
     - Mode change across ``rst_n``
   * - ``mode6_close_starts``
     - Starts of frame closer than 192 cycles in the mode: the drops at
       start of frame and at decode start that the predictor gives, by
       sequence number, order kept.
     - ``drop_sof_mode_6``, ``drop_decode_mode_6``
   * - ``rx_mode6_rate``
     - ``mgw_rx`` in the six-iteration mode at 49 symbol beats in every 120
       cycles: no drop, every frame exact.
     - System top in the mode
   * - ``rx_mode_commit``
     - A system commit that changes the decoder's mode, each way, under
       traffic: frames dropped from the group start until the decoder is
       empty, by sequence number and counters, the first frame of the new
       mode exact (review case 24).
     - Mode change through ``mgw_rx``
   * - ``rx_mode_commit_stall``
     - ``rx_mode_commit`` with the output ready in 65% of cycles at random:
       the drain lasts until the last old frame's last beat is taken, and
       the drops for the mode, for want of a set and at decode start are
       predicted by sequence number and counters.
     - Mode change through ``mgw_rx`` under backpressure

The built frames of ``mode6_iters`` and ``mode6_writes`` start from a random
codeword of the encoder model at scale 0x10, with right signs of magnitude 2
to 7. Every frame goes to the model before it is sent, and the test fails if
the model's result misses the case. The wrong bits have magnitude 7.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Case
     - Frame
     - Configuration
   * - Stop after 2j+2 halves, soft build (j = 0 to 4)
     - One wrong bit. It is corrected in half 0 and comes back wrong in every
       half whose weight is below 7, so half 2j+1 is the first quiet one.
     - l = 0, w_1 to w_j below 7, w_(j+1) at 7 or more and every later
       weight above it
   * - Stop after 2j+3 halves, soft build (j = 0 to 4)
     - One row with three wrong bits and a right bit of magnitude 1, in four
       positions that lie more than two flips from any codeword once the
       right bit is flipped. Attempts A and B fail on the row, and the
       column vetoes hold the wrong bits until half 2j+1 corrects them.
     - l = j, T_1 to T_j at 7 or less, w_1 to w_j at 5 or less, w_(j+1) at 7
       or more and every later weight above it
   * - Stop after g+2 halves, hard build (g = 1 to 9)
     - A band of 2g-1 rows, row i with wrong bits in band columns i to i+2.
       The two columns at each end hold fewer than three, so the band is
       corrected from both ends, the last codewords in half g. A single
       wrong bit stops after 2 halves.
     - Any soft settings
   * - Failures and vetoes in iterations 5 and 6
     - The row of three wrong bits in the soft build, and a 3 x 3 block of
       wrong bits in the hard build, which never decode.
     - N = 6, and in the soft build l = 6, every T at 7 or less and every
       weight at 5 or less

A row or column with exactly three errors never decodes, because a codeword
within two flips of it would lie within five flips of the sent one, below the
code's distance of 6. The four positions of the failing row are drawn again
until no one or two locators cancel their syndromes (``mgw_gf`` in the
testbench), so attempt B fails as well.

The frames of ``mode6_writes`` are stops from the table above, and the
written register changes their result in the soft build as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Register
     - Frame
     - Change
   * - CTRL
     - Any stop, in both builds
     - Early stop off, or N lowered to half the stop's halves or less
   * - SCALE
     - Stop after 2j+2 halves (j = 1 to 4), the wrong bit at input
       magnitude 7 or 8, w_1 to w_j from 4 to 6
     - Scale 0x04 to 0x08, which stores the wrong bit at 4 or less
   * - WEIGHTS
     - Stop after 2j+2 halves (j = 0 to 3)
     - w_(j+1) lowered below 7
   * - THRESH
     - Stop after 2 halves, with l = 1 and T_1 from 8 to 14
     - T_1 lowered to 7 or less, which vetoes the wrong bit in half 0
   * - ITER56
     - Stop after 10 halves
     - w_5 lowered below 7, so no half can stop

Demapper tests
~~~~~~~~~~~~~~

The demapper has its own testbench in ``dv/tb_dm`` (top ``tb_dm``). Tests
named ``dm_*`` run on ``mgw_demap`` alone and ``rx_*`` on ``mgw_rx``; every
test in the list runs in both builds. The scoreboard follows groups,
resynchronisations and commits as the specification gives them, predicts
every LLR (or hard bit) from the C model with the table in force at the
group start, and compares every beat on ``m_axis_llr`` bit for bit,
``tuser`` and ``tlast`` included. In ``mgw_rx`` a checker predicts each
frame's LLRs the same way, decodes them with the decoder model and the
settings in force at the frame's start, and compares every information bit
and status word. The decoder's start of frame is inside ``mgw_rx``, so the
checker places it ``LAT_DM`` cycles after the symbol beat that completes the
frame's first LLR beat, which the specification makes exact while the
symbols follow the line-rate pattern. It applies decoder register writes,
COMMIT writes, the commit strobe of a system commit (one cycle after the
group start) and ``presetn`` to that edge with the collision rules of the
specification, taking the registers as they stood before the edge. Off the
line-rate pattern the start can come up to 40 cycles later, and the checker
stops with "not predicted" at any such event in that window. It also
predicts the frames that the decoder aborts: the frame cut by a
resynchronisation, and a frame whose symbol beats span more than the idle
allowance. The latency of a frame's last LLR beat is not specified, so a
span is taken as kept up to 141 cycles (138 off the pattern) and as aborted
from 160 cycles off the pattern. On the pattern the checker uses two bounds
that follow from the specification: the last beat reaches the decoder no
earlier than ``LAT_DM - 1`` cycles after the symbol beat that completes it
(the pipeline without the first word's wait), and before the next frame's
first beat. A frame that spans 145 cycles or more is therefore aborted, and a
frame with a longer span than 141 cycles is kept when the next start of frame
comes at most ``128 + G`` cycles after its own. Any other span, or a
resynchronisation that may or may not catch a frame's first or last LLR
beat, stops the test as not predicted. The demapper's own tests measured the
span at the output within one cycle of the span at the input at the line
rate, and up to four cycles longer above it.

Tests that set ``predict_drops`` also predict the decoder's schedule from the
ports (``mgw_rx_check.svh``). The checker counts slot starts from the release
of ``rst_n``, gives each kept start of frame the set at the fill pointer,
places beat 127 of each frame between the two bounds above, and takes the
decode start at the first of the two slot starts that follow whose channel is
free and whose set egress has read. A frame is dropped at its start when the
owner of its set was not launched in a cycle before it, and the launch is
read off the output as the cycle 6 cycles before the frame's first beat is
valid. A set counts as read once its last output beat is taken and as unread
until beat 95 is taken, as in the schedule predictor of ``dv/tb``. Each drop
is predicted by sequence number, the frame must never leave, the frames that
leave must come in the predicted order, and DROP_SOF, DROP_DECODE, FRAMES_IN
and FRAMES_OUT must match. A case where the outcome depends on what the
specification leaves open stops the test as not predicted. To avoid a decode
start during the last reads of its set, the random output sink of the drop
tests takes beat 95 only where the remaining beats can be taken back to back
before the next decode start into that set, or after that decode start has
passed. The symbol unit also has a unit testbench
(``make unit-dm_sym``) that runs a soft and a hard unit side by side on
200,000 symbols a seed against the model, with every table field driven at
its own stage and tables that change between single symbols.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``dm_smoke``, ``dm_random_tables``
     - Random tables (random magnitudes, signs, indices and shift) and
       random symbols over several groups, bit-exact.
   * - ``dm_ties``
     - Equal metrics at the global minimum and inside one half, so that the
       hard build's lowest-label rule and the soft minima are both reached.
   * - ``dm_zero_symbols``, ``dm_full_scale``, ``dm_zero_magnitude``
     - All-zero symbols, components of -128 and 127, and a magnitude of 0.
   * - ``dm_saturation``
     - LLRs saturated both ways at small shifts, SAT_LLRS and its interrupt
       bit.
   * - ``dm_sync``, ``dm_sync_backpressure``
     - Group starts marked at the flywheel position, unmarked, early, late
       and missing, with and without LLR backpressure. RESYNCS counts, and
       only the cut group is discarded.
   * - ``dm_no_table``
     - Groups before any commit leave no frame and count in DISCARDED.
   * - ``dm_presetn``, ``dm_rst_n``, ``dm_rst_n_backpressure``
     - Each reset alone in mid-group, with an APB access and a symbol beat
       in the first cycle after it ends. After ``presetn`` the group in
       flight stays bit-exact and the next one is discarded, and after
       ``rst_n`` the block recovers at the next group start.
   * - ``dm_commit_every_group``, ``dm_commit_resync``
     - A new random table committed for every group, and applied at
       resynchronisations in every position of the word cut.
   * - ``dm_shadow_pending``, ``dm_commit_stopped``, ``dm_collisions``
     - A magnitude written while a commit is pending, a commit pending
       while the stream stops, and the collisions of the specification's
       table.
   * - ``dm_system_commit``
     - A system commit pulses ``dec_commit`` once, at a fixed delay after
       it is applied.
   * - ``dm_backpressure``
     - Random backpressure on ``m_axis_llr``, nothing lost or repeated.
   * - ``dm_line_rate``, ``dm_line_rate_gaps``
     - Symbol beats at the line rate over 66 frames, then with beats left
       out. ``s_axis_sym_tready`` never falls, and the latency of each
       frame position is constant and at most 16 cycles.
   * - ``dm_full_rate``
     - Beats offered in every cycle are taken 256 in 384 cycles, nothing
       lost.
   * - ``dm_regs``, ``dm_irq``
     - Every field and reset value, ``pslverr``, the three-one-bit rule of
       the magnitudes, the snapshot, and each interrupt source and mask.
   * - ``dm_point_strobes``
     - DM_POINT writes with byte lane 1 off (and random other lanes) keep
       bits 15:8, read back as merged, and demap with the merged entries.
   * - ``dm_counter_saturation``
     - The four counters are placed 2, 1, 1 and 700 below 2^48-1 in the
       cycle after ``presetn`` is sampled low, by a module bound into the
       register file (``dv/tb_dm/mgw_dm_tb_counters.sv``). Discarded groups,
       demapped groups, saturated LLRs and resyncs then take each to
       2^48-1, where it holds, and each sets DM_IRQ_STATUS bit 3 and
       ``irq`` once. The bit stays clear after a clear while the counters
       keep counting events. SAT_LLRS does not move in the hard build.
   * - ``dm_stalled_starts``
     - 16 flywheel and marked group starts and 16 resyncs, each let into
       the input buffer while ``m_axis_llr`` holds a beat, so the symbol
       units stand still, with the stall ending at random or in the cycle
       the start is taken. Every LLR is bit-exact, and at least 8 of each
       kind must be taken while the output is held.
   * - ``dm_presetn_group_edge``
     - A marked beat taken at the edge that first samples ``presetn`` low,
       after a table is in place. The group must be demapped whole and the
       next group discarded.
   * - ``dm_resync_cut_frame``
     - Resyncs in quick succession (groups of 1 to 4 beats after a cut),
       with and without backpressure, so that a new resync comes while the
       output is inside a frame already cut. At least four such resyncs are
       required.
   * - ``dm_resync_no_table``
     - Resyncs at beats 1, 2, 3, 85, 86, 87, 127, 128, 170, 171, 172, 254
       and 255 of a group while no table is valid, before the first commit
       and after ``presetn``, and the same cuts of demapped groups once a
       commit is applied. Commits are applied at a resync and at a flywheel
       start, each followed by resyncs one and two beats later. Twelve
       groups demapped before ``presetn`` are each cut by a resync into a
       group with no table: with one of their LLR beats held on
       ``m_axis_llr``, with their words waiting in the input buffer behind a
       held output, or one or two beats after the beat that completes the
       first word of frame 1 or 2. The last part runs with random gaps and
       backpressure, with the commit written while a discarded group
       streams in. At each step the test reads GROUPS, RESYNCS, DISCARDED,
       DM_COMMIT and interrupt bits 0, 1 and 4, and compares them and the
       number of whole frames out with values it works out from the group
       rules alone.
   * - ``rx_loop``
     - Encoder, mapper, 4D AWGN channel, demapper and decoder with
       PM-8QAM and the ring-switched format at high SNR: every frame leaves
       and every information bit is right.
   * - ``rx_sys_commit``, ``rx_commit_every_group``
     - System commits at random times, and one cycle before, with and after
       a group start: every frame is decoded with a table and a decoder
       configuration from the same commit.
   * - ``rx_regs``
     - The two windows of the 13-bit address, ``pslverr`` outside them, and
       ``irq`` as the OR of both interrupts.
   * - ``rx_resets``
     - Each reset in mid-group at system level, with a system commit
       pending across ``rst_n``.
   * - ``rx_line_rate``
     - 66 frames at the line rate with four iterations: the decoder counts
       66 frames in and out, no drop and no framing error.
   * - ``rx_dec_writes``
     - Decoder CTRL, SCALE, WEIGHTS, THRESH and COMMIT writes under
       line-rate traffic, at random edges and timed to land from two edges
       before to two after a decoder start of frame, among them new
       iteration counts committed next to a start of frame, with occasional
       system commits. At least 20 register events must land within two
       edges of a start of frame.
   * - ``rx_presetn_sof``
     - ``presetn`` pulses of 1 to 4 cycles whose first low edge is from two
       edges before to two after a decoder start of frame, under line-rate
       traffic, each followed by a new table, new settings and a system
       commit. Every frame is checked against the model and the source.
   * - ``rx_gaps_few``
     - One, two or three line-rate beats left out inside a frame, in one
       place or two, and frames with just more beats left out than the idle
       allowance takes (4 to 6 in frame 0 of a group, 5 to 7 in frames 1 and
       2). Frame 0 takes up to two beats and frames 1 and 2 up to three. The
       frames within the allowance leave exact, each of one, two and three
       beats at least once, and the others are aborted and counted in
       FRAMING_ERR.
   * - ``rx_gaps_many``
     - 20 to 40 beats left out inside one frame of each group: that frame is
       aborted and counted in FRAMING_ERR, and every other frame is exact.
   * - ``rx_info_stall``
     - Random stalls of ``m_axis_info`` (a stall of 1 to 10 cycles starting
       in 2% of cycles) at the line rate: no drop, every frame exact, and
       each stalled beat held unchanged.
   * - ``rx_info_drops``
     - Random backpressure on ``m_axis_info`` at the line rate, ready in 45%,
       60% or 75% of cycles from group 2 to group 10 of 14, with the schedule
       predicted. Frames are dropped for want of a set and at decode start,
       at least one of each, every drop by sequence number, and DROP_SOF,
       DROP_DECODE, FRAMES_IN and FRAMES_OUT match the prediction.
   * - ``rx_resync_line``
     - A resync inside a frame of every other group at the line rate: the
       cut frame is aborted, FRAMING_ERR and RESYNCS count each once, and
       every other frame is exact.

``mgw_dm_in_chk``, ``mgw_dm_out_chk``, ``mgw_dm_regs_chk`` and
``mgw_dm_sym_chk`` are bound in the demapper testbench and check the
handshakes, the hold of stage 0 and of the tags on held edges, the
gearboxes' fill bounds, commit timing, energies, counters and interrupts,
and the range of every LLR. ``make formal-dm_gearbox`` proves, without a
depth bound, that both gearboxes pass every item once and in order at a
group of 4 beats and 6 words, with the real buffer sizes, group starts,
flushes and backpressure.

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
   * - Six-iteration mode: ``tready`` never falls and no frame is dropped
       across 64 frames 192 cycles apart with egress ready
     - ``make top TEST=mode6_throughput SEED=1101`` (part of ``make test``)
     - Frames, drops and the latency of every frame
   * - Six-iteration mode: latency identical for every frame (649 cycles,
       listed against the bound of 448 in the known issues)
     - ``make top TEST=mode6_latency SEED=1202`` (part of ``make test``)
     - The latency of every frame
   * - Six-iteration mode: at most 0.2 dB loss against floating-point
       SABM-SR with six iterations at post-FEC BER 1e-4
     - ``make ber BER_ARGS="--mode 6"``, on the model alone
     - BER curves, the loss, and the gain over four iterations

Coverage
--------

Line and branch coverage of the design is measured in Verilator over the
whole suite, with both builds merged. You run it with:

.. code-block:: sh

   make coverage BUILD=build/cov

The target builds each testbench once for each build it runs in, with
assertions on: the top-level testbench and the demapper's, alone and in the
system top, in the soft and the hard build, and every unit testbench. It runs
every test in ``dv/tests/tests.txt`` on its build and every unit test with
seed 1, each as soon as its build has passed, several at a time
(``COVERAGE_JOBS``, by default ``JOBS``). The builds come first, then the runs
that took longest in the last run in the same folder (``times.txt``), and at
most two of the large builds run at once, because each takes several
gigabytes. It merges the coverage
data of all runs, keeps the points of ``rtl/`` and prints the line and branch
figures, then every cover point by name with its count. A source point counts
as covered when any instance in either build reached it.

The target fails when the line or branch figure is below 90%, when a build or
run fails, when a run leaves no coverage data, or when an exclusion matches
nothing. A run listed on a line ``coverage NAME`` of
``dv/tests/known_failures.txt`` is reported as a known failure instead and
left out of the verdict, as ``make test`` does with the plain names of that
file, and each such run stands in the known issues below. A missed cover point is listed as ``MISS`` but does not fail the
target. ``COVERAGE_SELECT`` limits the runs to a regular expression of run
names (for example ``top-smoke``), which is useful for debugging only,
because the figures then cover part of the suite.

The results are left in ``build/cov/coverage``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``merged.dat``
     - Coverage data of all runs
   * - ``rtl.dat``
     - Points of ``rtl/`` after the exclusions
   * - ``annotated/``
     - Sources annotated with counts (``verilator_coverage --annotate``)
   * - ``uncovered.txt``
     - Each file of ``rtl/`` with the lines of its uncovered points
   * - ``logs/``
     - Build and run logs

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with a file
pattern, the lines (a number, a range, a regular expression or ``*``) and the
reason. Only the generated constant tables (``rtl/mgw_bdd_*_rom.v``) and
defaults that a checker asserts are never taken may be excluded. A figure
below 90% is raised with new tests, never with new exclusions.

The demapper's testbench ``tb_dm`` is built for coverage once for each
build and top (``mgw_demap`` alone and in ``mgw_rx``), and its runs are merged
with the decoder's. In a run of ``.ci/run`` on a clean clone (commit 7c996f3,
after the rework of the frame store's controls) ``make coverage`` reached
98.0% of the lines and 99.5% of the branches of ``rtl/``, with 246 of 246
cover points, while the three runs now listed as known failures left no
data. At commit 1a630ab it reached 97.9% and 99.5%, with 239 of 239. Its list of
points not fully taken in every instance (``build/coverage/uncovered.txt``)
names ten files. In the demapper and the shared counter bank these are
``mgw_dm_in_gear.v`` lines 152 and 155, ``mgw_dm_regs.v`` line 253 and
``mgw_sat_counters.v`` lines 67 and 78. In the register file they are the
byte-strobe branches of the shadow writes and reads (``mgw_regs.v`` lines 195
to 326), which the copy inside ``mgw_rx`` does not take. An earlier run of the
same commit's tests, before ``mode6_stall`` was added, left one cover point
not taken, a six-iteration frame leaving behind a stall. The run before the tests
``dm_counter_saturation``, ``dm_stalled_starts``, ``dm_resync_cut_frame`` and
``dm_point_strobes`` were added (commit 658607a) had left six demapper points
not taken, among them the saturated state of a counter and a DM_POINT write
with byte lane 1 off. Which case each remaining point stands for was not
worked out from the annotated sources, and none is excluded. ``mgw_dm_slice.v``
holds no line or branch point.

The lane is built once per build as a Verilator library and its wrapper
replaces ``rtl/mgw_lane.v`` in the top-level testbench and in the system top,
so that its code is compiled once instead of sixteen times in each, and both
benches of a build link the same library. The lane checkers and cover points
run inside the library. Each testbench is verilated first and its C++
compiled after, because Verilator's own build keeps its process, up to 4 GB,
for the whole compile. The C++ is compiled with ``-O1``, except that of the
unit testbenches, which is compiled with ``-O0`` because each of them runs
for about a second.

Cover points
~~~~~~~~~~~~

The covergroups of the testbench (``dv/tb/mgw_tb_cov.svh``) sample the
configuration cross, halves run, early and uncorrectable flags, exact
latency, idle cycles, slot phase, framing kinds and the register written in
flight. ``mode6_writes`` hits every bin of the last on every seed. The test
plan's remaining cover points are cover properties on internal signals, bound
into the units by ``dv/checkers/mgw_cover.sv``:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Event
   * - ``sets_full_stall``
     - Top
     - All four frame sets busy while egress is stalled
   * - ``drop_sof``, ``drop_decode``
     - Ingress, top
     - A frame dropped at start of frame, at decode start
   * - ``early_stop_half_1`` to ``early_stop_half_10``
     - Top
     - A frame stopped early after half 1 to 10 (7 to 10 in the
       six-iteration mode only). ``mode6_iters`` hits all ten on every seed
       in both builds.
   * - ``iters_1_started_4`` to ``iters_4_started_4``,
       ``iters_1_started_6`` to ``iters_6_started_6``
     - Top
     - A frame of each iteration count started in each mode
   * - ``drop_sof_mode_6``, ``drop_decode_mode_6``, ``framing_mode_6``,
       ``framing_idle_exceeded_mode_6``
     - Ingress, top
     - Each drop cause and framing error in the six-iteration mode
   * - ``drop_mode_of_4``, ``drop_mode_of_6``, ``drop_mode_cuts_frame``,
       ``mode_drop_info_stalled``
     - Ingress, top
     - A start of frame dropped for its mode, each way, when it cuts a
       frame, and while egress is stalled
   * - ``mode_change_to_6``, ``mode_change_to_4``,
       ``commit_to_six_iterations``, ``commit_to_four_iterations``
     - Ingress, registers
     - A frame taken in the other mode than the one before it, and a commit
       that changes the mode, each way
   * - ``ctrl_clamp_four_iterations``, ``ctrl_clamp_six_iterations``
     - Registers
     - A CTRL write clamped against a mode bit of 0 and of 1
   * - ``fail_iter5_counted``, ``fail_iter6_counted``,
       ``veto_iter5_counted``, ``veto_iter6_counted``
     - Monitor
     - Counters 18 to 21 counting. ``mode6_iters`` hits the failure points
       on every seed in both builds and the veto points in the soft build.
   * - ``framing_sof_inside_frame``, ``framing_one_beat_frame``,
       ``framing_one_beat_cuts_frame``, ``framing_early_tlast``,
       ``framing_missing_tlast``, ``framing_idle_exceeded``,
       ``framing_idle_exceeded_on_beat``
     - Ingress
     - Each framing error, and the double error of a one-beat frame that
       cuts a frame
   * - ``commit_with_sof``, ``shadow_write_with_commit_sof``,
       ``snapshot_with_event``, ``irq_clear_with_drop``,
       ``irq_clear_with_framing``, ``irq_clear_with_uncorrectable``,
       ``irq_clear_with_saturation``, ``irq_clear_with_enc_framing``,
       ``event_on_saturated_counter``, ``sof_first_cycle_after_reset``,
       ``enc_sof_first_cycle_after_reset``, ``enc_double_framing_error``
     - Registers, monitor, top
     - The collisions of one cycle in the specification
   * - ``counter_saturated``
     - Monitor
     - A counter reaches 2^48 - 1
   * - ``veto_in_window``, ``veto_out_of_window``
     - Lane
     - Attempt A flips a marked bit with the veto enabled, and disabled
   * - ``attempt_b_chosen``
     - Lane
     - Attempt B is taken because attempt A failed
   * - ``least_reliable_tie``
     - Lane
     - Two or more positions share the smallest magnitude

What Verilator leaves unchecked
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Verilator simulates two states, so every ``$isunknown`` check and every
  ``===`` or ``!==`` comparison against unknown bits passes. Unknown values
  are checked by the simulator of ``make test`` only.
* It ignores ``or``, ``within`` and ``[->N]`` in concurrent assertions and
  ``binsof`` in covergroups. None of the current assertions and covergroups
  use them, so nothing is lost today, but a new property that does is not
  checked by the coverage run.
* ``get_coverage()`` and ``get_inst_coverage()`` return 0, so the testbench
  prints no covergroup figures there. The coverage script reads the counts of
  every bin from the coverage data instead.

The figures below are from ``make coverage`` on the RTL of release 1.0 (whole
suite and every unit test, both builds merged, 677 s on eight cores in the
continuous-integration run of commit 049ce72). A point is a Verilator
coverage point counted once over all instances, not a source line. The only
exclusions are the three generated constant tables.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Line coverage of ``rtl/``
     - at least 90%
     - 96.9% (185 of 191 points)
   * - Branch coverage of ``rtl/``
     - at least 90%
     - 99.2% (379 of 382 points)
   * - Cover points
     - every point hit
     - 135 of 135 hit (239 of 239 with the six-iteration mode, commit 1a630ab)

Formal proofs
-------------

The proofs run with SymbiYosys on Yosys's SystemVerilog reader. Each job is a
harness in ``dv/formal`` that wraps one unit, drives its inputs within the limits
that its neighbours keep, and follows the frames with a model. The scheduler and
encoder framing harnesses take their model from the same module as their bound
checkers (``dv/checkers/mgw_sched_track.sv`` and ``dv/checkers/mgw_enc_track.sv``),
so the proof and the tests follow the frames alike. The properties are immediate
assertions. Each one is also a concurrent assertion in a bound checker, so it runs
in every top-level test as well.

You run every job with ``make formal``. A job passes only when SymbiYosys ends
with ``DONE (PASS``, and a failed or undecided job stops the target.

.. list-table::
   :header-rows: 1
   :widths: 14 46 22 18

   * - Job
     - Properties
     - Mode
     - Checker
   * - ``fbuf_skew``
     - Every stripe address and rotation of the skewed banks places and returns
       each tile once.
     - Induction, depth 2
     - ``mgw_fbuf_chk``
   * - ``alloc_order``
     - Frame sets are handed out in ring order, a held set is never offered,
       and the busy flags follow decode start and egress drain.
     - Unbounded (PDR)
     - ``mgw_fbuf_chk``
   * - ``eg_queue``
     - Egress launches only the oldest waiting frame, with its own set, never
       before its launch time and never while the previous frame is leaving. A
       frame that is due is launched in that cycle when egress is free. The
       last beat of each frame carries the sequence number of the frame
       launched, so no frame is lost or sent twice. At most four frames wait.
     - Induction, depth 4
     - ``mgw_eg_queue_chk``
   * - ``sched``
     - In both modes, a completed fill starts or is dropped within 32 cycles,
       only at a slot start and with its own set. A six-iteration frame starts
       or is dropped only in the two slots after ``t0 + 227``, within 32
       cycles of it. A channel holds one frame at a time, for exactly 256 or
       384 cycles by the mode, and reports it done once at its end, with its
       mode, a due flag that matches the launch target of that mode, and never
       ahead of a frame that started before it. No decode write-back (read
       plus 16 cycles) lands in a set that egress is reading, from its launch
       to the read of its stripe 15.
     - Induction, depth 2
     - ``mgw_sched_chan_chk``, ``mgw_sched_chk``, ``mgw_set_use_chk``
   * - ``enc_col``
     - A column of the encoder leaves its information rows unchanged, then rows
       239 to 254 equal the remainder of the column times x^16 divided by the
       generator (formed in the harness from the minimal polynomials of a and
       a^3), and row 255 is the parity of all rows before it.
     - Induction, depth 2
     - ``mgw_enc_frame_chk``
   * - ``enc_frame``
     - Every frame that starts leaves as exactly 128 beats, with the start flag
       on beat 0 and the last flag on beat 127 only, so its parity beats leave
       once. Each information row that the framing rules keep leaves once, in
       order and in its own beat, and the rows that a cut frame lacks leave as
       zero rows. Input ready is low only while a beat is held, while zero or
       parity rows are sent, or in the cycle after reset. At most three frames
       are in flight.
     - Induction, depth 3
     - ``mgw_enc_frame_chk``

Sizes are reduced where this does not change the property. The scheduler runs
with 4 lanes (``LANES=4``) and free lane results, so the early stop can take any
path. The egress harness cuts the row check (``mgw_eg_check``), whose flags reach
only the uncorrectable bit, so that the stripe buffers drop out of the model. The
column proof follows column 0 of the 256, which are all alike.

The egress and encoder proofs close by induction with extra assertions that tie
the unit's internal registers to the harness model (the queue entries, their
launch targets and due flags, the frame record, the column remainder, and the
encoder's hold, fill and pipeline stages). A rewrite of those units must update
these assertions.

The scheduler proof also closes by induction. Its harness ties the slot
counter, the pending record and its candidate count, the aged-frame flag, each
channel's half, set, mode and due flag, the read and write-back pipeline, and
the state of each frame set to the tracking model, and a rewrite of the
scheduler must update these assertions. The frame's mode and stamp are free
inputs, so one job covers both modes and every stamp with the full 12-bit time
arithmetic. The inputs are limited only to what ingress, the register file and
egress guarantee. For the six-iteration mode these are its fill by
``t0 + 227``, a record that is stable in the cycle before the fill, and one
mode for all frames waiting or decoding (``a_fill_by_start``,
``a_record_stable`` and ``a_one_mode`` in ``mgw_sched_chk``). Each property
carries the label of its concurrent assertion.

The egress proof takes 2 to 6 minutes depending on the load of the machine,
the encoder framing proof about a minute, and the other jobs, the scheduler
among them (4 s in the last run of ``make formal-sched``), take seconds.

Bound checkers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Checker
     - Bound to
     - Checks
   * - ``mgw_eg_queue_chk``
     - ``mgw_egress``
     - Launch order, set, launch time, one frame at a time, queue room, and the
       sequence number on every last beat
   * - ``mgw_sched_chan_chk``
     - ``mgw_sched``, inside ``mgw_sched_chk``
     - Start or drop within the wait bound, start at a slot start, one frame a
       channel, done at 256 cycles, reads of the channel's own set. It runs on
       the tracking model of ``mgw_sched_chk``, so both checkers follow the
       frames with one instance of it.
   * - ``mgw_set_use_chk``
     - ``mgw_top``
     - No decode write-back into a set while egress reads it, and no launch of
       a set in the cycle decode writes it
   * - ``mgw_enc_frame_chk``
     - ``mgw_enc``
     - 128 beats a frame with the start and last flags on beats 0 and 127,
       every kept information row once and in order, zero rows after a cut,
       and every column a codeword with even parity
   * - ``mgw_fbuf_chk``
     - ``mgw_fbuf``
     - One user of each store a cycle, the bank skew of every access, no
       request of any user in the first cycle after ``rst_n`` rises
       (``a_idle_after_reset``), because the bank copies of the reset release
       the network controls a cycle late, and each lane's copy of the lane
       controls equal to those of ``eng_in_tag`` whenever ``eng_in_valid``
   * - ``mgw_ingress_chk``
     - ``mgw_ingress``
     - Every bank's stripe copy equal to the stripe whenever ``ch_wr_valid``,
       besides the framing, fill and mode rules
   * - ``mgw_dm_in_chk``
     - ``mgw_dm_in``
     - The gearbox's advance equal to the advance predicted at the edge
       before (``a_advance_follows``), on which its registered take relies,
       besides the group, resynchronisation and discard rules

The scheduler, frame-set, encoder framing, register and monitor checkers and
the checkers of ingress, lane, decoder, encoder and egress start an assertion
only at an edge that samples their reset high, besides disabling
it while the reset is low. The disable sees the reset level after the edge, so
at the one edge that samples a one-cycle pulse low it would let an attempt start
from the state before the reset and fail when the reset clears that state.

Planted faults
--------------

The table ``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row names
one line of the RTL, the fault planted there and the tests that must fail on
it, or ``eqy TOP PARAMS`` when the fault is proved equivalent to the original
module. You run them with ``make mutants``, which plants each fault in a copy
of the RTL under the build folder, builds it, and runs the row's tests in turn
until one fails. A row is killed when a test fails while its testbench still
compiles. The target fails on any survivor, time-out or row that does not
build. Only rows of units listed in ``dv/mutants/units.txt`` run, and
``MUTANTS_ARGS="--ids m40,m41"`` runs a few rows.

Rows m01 to m36 were drawn with ``shuf`` from a fixed random source, half of
them in control logic, and are caught by unit tests. Rows m37 to m109 are
aimed: each was placed by hand on a line where an engineer is likely to go
wrong, and its fault was picked from the same fixed list of operators, which
also holds shift direction, ``>`` to ``>=``, ``+`` to ``-`` and back, dropped
negations and a crossed port connection (``crossed connection``, for the
wiring of ``mgw_top.v``). ``make mutants-aim AIM_ARGS="--at FILE:LINE
--operator NAME --unit UNIT --test TESTS"`` adds such a row after checking that
it builds. Every row was committed before it was first run. Rows already in
the table are never drawn again, and ``make mutants-draw`` adds drawn rows for
one unit with the next free ids.

Rows m151 to m171 were drawn for the six-iteration mode with
``make mutants-draw DRAW_ARGS="--since 6a42967 --count N"``, which draws only
from the RTL lines added or changed since that commit, the last before the
mode. They fall on the clamp against the mode bit, the routing of counters 18
to 21, the early-stop weight checks of w_5 and w_6, the weight, threshold and
veto index of the tag, the channel hold, the due flag by mode and the gating
of the ingress events, eleven of them in control logic. Rows m151 to m163 name the
unit test of their file, and rows m164 to m171 were drawn for top-level tests
alone. Twelve rows whose lines the mode replaced left the table (m18, m24,
m38, m40, m41, m42, m45, m46, m49, m103, m148 and m149).

The rework of the frame store's control distribution and of the
demapper's input gearbox added rows m172 to m221, aimed at every changed
line where an operator applies: the per-bank registers of the reset and the
requests, the masking of the requests by ``rst_n``, the slice copies and the
lane-control copies of the read network (m172 to m180, m190), the write
network's bank reset copies and write-back hold, the ingress stripe copies,
the weight-check loop and the monitor's index function (m181 to m187, m189),
the engine's lane-control copies (m188), and the take, placement and
prediction of the input gearbox (m191 to m221). Rows m04, m58, m102, m117,
m118, m122, m139, m151, m153, m165, m166 and m171 left the table because
their lines are gone. Row m143 left because its fault named the central
egress stripe register that the read network no longer has, so its copy no
longer built under lint, and m190 plants the same kind of fault (the
egress rotator taking the request's stripe) on the copies.

After an RTL edit, ``make mutants-reline`` points each row at the line that now
holds its text (the nearest copy when the text stands more than once), and
reports rows whose line is gone. Such a row leaves the table (``reline
--drop-gone``). A module without registers is proved equivalent at its ports
alone, because eqy would otherwise prove each named net of a wide tree as a
partition of its own.

Every hand-written RTL file has at least one row. The aimed rows cover the
following.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Area
     - Faults
   * - Decoding datapath
     - The S1 and S3 tap weights, the closed-form locator and its classes
       (none, one, two, uncorrectable), the extended-parity rule on one and
       two errors, the modulo-255 position arithmetic, the retry syndromes
       and parity adjusted for the least reliable bit, the stage enables of
       the least-reliable search and its lowest-index tie-break, a weight
       equal to the channel magnitude, the marking threshold, the veto
       window, the choice between the attempts, the change flag behind early
       stop in both builds, the corrected-ones count, and lane and engine
       wiring.
   * - Frame store and egress
     - The column bank skew, the direction and amount of the rotators, the
       column transpose index and the stage that steers it, the set decode
       and enables of the bank controls, the RAM write enable, the
       allocator's abort set and ring step, and in egress the stripe buffer a
       beat reads, the launch condition, the hold of a beat under
       backpressure, the row check and its accumulation, the uncorrectable
       flag, the sequence and halves fields of a queued or bypassed frame,
       the queue head and the due flag of a frame that falls due as it is
       pushed.
   * - Control and wiring
     - In the scheduler the slot phase, the drop at decode start, the
       iteration count, the weight and threshold index, the veto window,
       early stop, the half count and the early due flag. In ingress the drop
       at start of frame, the framing error count, and the scaler's rounding
       and saturation. The monitor's per-iteration routing, snapshot and
       saturation, the register file's commit, interrupt mask and counter
       read decode, the encoder's end of information, and five crossed
       connections in ``mgw_top.v`` (the two drop events, the uncorrectable
       interrupt source, the frame-out count, the lane success flags and the
       encoder's output ready).
   * - Demapper and receive top
     - In the symbol unit the sign of a term, the label split of the shared
       minima, the minimum on a tie, the hard build's tie rule at the first
       and last stage, the rounding increment and the saturation test. In
       the input the flywheel and resynchronisation conditions, the group
       position, the restart of the word index at a resynchronisation and
       the gearbox's word load and its prediction of the next load. In the
       output the take of a word at a flush, the advance, the start-of-frame
       flag, the frame count at a flush, the emit of a beat and the
       saturated LLRs of the short word. In the register file the commit
       request, when a commit is applied, the table-valid flag, the table
       ready to the input, the system commit strobe and the squares behind
       the energies. Also the stage at which a slice copies the table, the
       slice's clock enable, and in ``mgw_rx.v`` the decoder's commit input
       and the shared interrupt.

The figures below are from ``make mutants JOBS=8`` on the whole table, in the
continuous-integration run of commit 658607a (474 s on eight cores).

.. list-table::
   :header-rows: 1

   * - Rows
     - Killed
     - Killed by top-level tests alone
     - Proved equivalent
     - Survived
     - Timed out
     - Did not build
   * - 137
     - 132
     - 93
     - 5 (m22, m25, m27, m112, m122)
     - 0
     - 0
     - 0

Seven aimed rows survived the tests first named for them, and each is now
killed by a test added for it: m92 (a change flag that misses two-flip
corrections) by ``hidden_rows``, m97 (the halves field of a queued frame) by
``store_queue_status``, m99 (the row check) by ``store_row_check_pairs``,
m103 (the due flag of a frame pushed as it falls due) by
``store_late_decode``, m47 (the rounding constant) by ``scale_rounding``, m57
(the uncorrectable interrupt source) by ``irq_sources`` and m109 (the early
due flag) by ``launch_deadline``. Row m21 (the saturation compare of the
ingress scaler) left the table because its line is gone.

Rows m110 to m141 cover the demapper and the receive top, in the units
``dm_sym``, ``dm_in``, ``dm_out``, ``dm_regs`` and ``rx``. Twenty-one of the 29
rows are in control logic, and 13 name only system tests of ``mgw_rx``
(``rx_*``). Every row was committed before its first run. The table below
gives them alone, from the same run, in which all 13 of those rows were
killed by an ``rx_*`` test.

.. list-table::
   :header-rows: 1

   * - Rows
     - Killed
     - Killed by top-level tests alone
     - Proved equivalent
     - Survived
     - Timed out
     - Did not build
   * - 29
     - 27
     - 21
     - 2 (m112, m122)
     - 0
     - 0
     - 0

Row m112 turns ``<`` into ``<=`` in the minimum of two metrics, which returns
the same value on a tie. Row m122 changes the input gearbox's prediction of the
next word load, which can differ only when one or three quarters remain, where
the ready output is high either way. Both are proved equivalent at the ports
and register outputs. Row m120 stops the word index from restarting at a
resynchronisation. The group after the cut is then cut into words from another
index, which leaves its LLRs unchanged while the table stays the same, but
delays the slices' copy of a newly committed table. It survived ``dm_sync`` and
``dm_sync_backpressure``, and is killed by ``dm_commit_resync``, which applies
a new table at every resynchronisation. Rows m121, m126 and m133 left the
table because their lines changed, and m139, m140 and m141 took their places.
The runner proves an equivalent row by matching the module's ports and
register outputs only, because matching every named net of the minima tree
made a partition of each and took about 85 minutes for m112.

Gate level and equivalence
--------------------------

The platform's ``fakeram7_64x256`` macro has no simulation model, so one is
written from its Liberty and LEF in ``dv/models/fakeram7_64x256.v``. Every
input is sampled at the rising clock edge and a read returns its word in the
cycle after the edge that took the address. The Liberty leaves ``rd_out``
open during a write and while the macro is not enabled, and the model gives
x in both cases. The frame store takes read data only in the cycle after a
read, so the design never sees those x values. You run a top-level test on
the RTL with its macros in place of the behavioural arrays with
``make top-macros TEST=name SEED=n [VARIANT=hard]``.

``make gate`` and ``make gate-hard`` take the full-size flat netlist of
``make synth`` or ``make synth-hard`` and simulate it with the platform's
RVT cell models, without delays, and the macro model. Each runs three tests.

* Reset from x (``dv/gate/reset_tb.sv``). Nothing is initialized, so every
  register is x at time 0. Both resets are held low for 16 cycles and the
  block then idles for 64 cycles. Every control output
  (``s_axis_llr_tready``, ``m_axis_info_tvalid``, ``m_axis_info_tlast``,
  ``s_axis_enc_tready``, ``m_axis_enc_tvalid``, ``m_axis_enc_tlast``,
  ``pready``, ``pslverr``, ``irq``) must be 0 or 1 from the first rising
  edge on, and the reset levels of the specification must hold.
* The build's smoke test (``smoke`` or ``hard_smoke``) on the netlist, with
  the model and scoreboard as in RTL. The bound checkers are left out,
  because they name RTL modules that the flat netlist lacks.
* The six-iteration smoke test (``mode6_smoke``) on the netlist, in the same
  way.

``make equiv-<block>`` synthesizes one block and proves that netlist equal to
its RTL. ``make equiv-routed-<block>`` proves the routed netlist of a layout
(``make pnr``) against the RTL of the commit it was laid out from. The RAM
macros are compared at their pins, and an x of the RTL may take any value.
Only a proof passes: a netlist that is not equivalent, no answer, a refused
input and a failed run are all failures. ``make equiv-results`` lists every
result. The check fails as it should on a planted fault (one NAND2 of the
``mgw_regs`` netlist changed to an AND2 was reported on ``prdata[0]``).

The gate-level runs below took the netlists of ``make synth`` and
``make synth-hard`` at the default period. The runs of commit 585145e, the RTL
of release 1.0, passed them with ``GATE_NETLIST``. The runs of commit 216b222,
which holds the fan-out copies (doc/synthesis.rst), used the netlists of that
commit. The runs of commit 75f57d5, with the frame store's bank, slice and
lane copies, used the 1876 ps netlists of that commit with ``make gate`` and
``make gate-hard`` (``BUILD`` naming the folder of the synthesis run). The
soft build's three tests took 1 min 54 s and the hard build's 1 min 5 s.

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - RTL commit
     - Result
   * - Reset from x, soft build
     - ``make gate-reset-soft``
     - 585145e
     - pass
   * - ``smoke`` on the soft netlist (1,455,976 cells, 384 macros)
     - ``make gate-smoke-soft``
     - 585145e
     - pass, latency 441
   * - Reset from x, hard build
     - ``make gate-reset-hard``
     - 585145e
     - pass
   * - ``hard_smoke`` on the hard netlist (549,496 cells, 128 macros)
     - ``make gate-smoke-hard``
     - 585145e
     - pass
   * - Reset from x, hard build
     - ``make gate-reset-hard``
     - 216b222
     - pass, 9 control outputs known
   * - ``hard_smoke`` on the hard netlist (542,182 cells, 128 macros)
     - ``make gate-smoke-hard``
     - 216b222
     - pass, latency 441
   * - Reset from x, soft build
     - ``make gate-reset-soft``
     - 216b222
     - pass, 9 control outputs known
   * - ``smoke`` on the soft netlist (1,442,468 cells, 384 macros)
     - ``make gate-smoke-soft``
     - 216b222
     - pass, latency 441
   * - Reset from x, soft build
     - ``make gate-reset-soft``
     - 75f57d5
     - pass, 9 control outputs known from the first cycle
   * - ``smoke`` on the soft netlist (1,429,068 cells, 384 macros)
     - ``make gate-smoke-soft``
     - 75f57d5
     - pass, latency 441
   * - ``mode6_smoke`` on the soft netlist
     - ``make gate-smoke6-soft``
     - 75f57d5
     - pass, latency 649
   * - Reset from x, hard build
     - ``make gate-reset-hard``
     - 75f57d5
     - pass, 9 control outputs known from the first cycle
   * - ``hard_smoke`` on the hard netlist (545,539 cells, 128 macros)
     - ``make gate-smoke-hard``
     - 75f57d5
     - pass, latency 441
   * - ``mode6_smoke`` on the hard netlist
     - ``make gate-smoke6-hard``
     - 75f57d5
     - pass, latency 649

Every routed netlist of ``make pnr`` (doc/layout.rst) that passed was
proved equal to the RTL of the commit it was laid out from. The rows below
are the latest proof of each block. Every block whose RTL changed in the
rework of the frame store's controls was laid out again, and those that
passed were proved at commits 91bf478 and 4d723d0, whose RTL of these blocks
is the final one. The write network and the hard read network were proved
only at older RTL, because their layouts of the final RTL do not pass
(known issues). The demapper's blocks are in doc/layout.rst.

.. list-table::
   :header-rows: 1

   * - Block
     - Routed cells
     - RTL commit
     - Result (``make equiv-routed-<block>``)
   * - ``mgw_regs``
     - 2,766
     - 376ad1b
     - equivalent
   * - ``mgw_mon``
     - 10,716
     - 4d723d0
     - equivalent
   * - ``mgw_sched``
     - 3,999
     - 4d723d0
     - equivalent
   * - ``mgw_sabm``
     - 44,009
     - 91bf478
     - equivalent
   * - ``mgw_bdd``
     - 4,049
     - 91bf478
     - equivalent
   * - ``mgw_ingress``
     - 137,967
     - 4d723d0
     - equivalent
   * - ``mgw_egress``
     - 58,166
     - 5704859
     - equivalent
   * - ``mgw_enc``
     - 31,678
     - 91bf478
     - equivalent
   * - ``mgw_alloc``
     - 94
     - 4632b37
     - equivalent
   * - ``mgw_ingress_hard``
     - 22,361
     - 4d723d0
     - equivalent
   * - ``mgw_sabm_hard``
     - 14,774
     - 91bf478
     - equivalent
   * - ``mgw_bdd_hard``
     - 2,355
     - 91bf478
     - equivalent
   * - ``mgw_ram_ch``
     - 5,159
     - 9e0adfc
     - equivalent
   * - ``mgw_ram_st``
     - 2,591
     - 9e0adfc
     - equivalent
   * - ``mgw_lane``
     - 47,666
     - 91bf478
     - equivalent
   * - ``mgw_engine`` (LANES=4)
     - 195,918
     - 91bf478
     - equivalent
   * - ``mgw_lane_hard``
     - 16,504
     - 91bf478
     - equivalent
   * - ``mgw_engine_hard`` (LANES=4)
     - 68,103
     - 91bf478
     - equivalent
   * - ``mgw_fbuf_wr``
     - 255,835
     - bf82bef
     - equivalent, at RTL older than the rework of its controls
   * - ``mgw_fbuf_rd_hard``
     - 276,552
     - c94b6d5
     - equivalent (321 s), at RTL older than the rework, though the layout misses setup and hold

Known issues
------------

Each item is a check that is not met or not run, or a weakness found while
testing, with its reason.

* The latency of the six-iteration mode is 649 cycles for every frame
  (``make top TEST=mode6_latency SEED=1202``), against the requirements'
  bound of 448 cycles. This is a miss of the mode that no schedule on these
  lanes can avoid: a fill of 128 beats and twelve half-iterations of 32
  cycles alone take 512 cycles. The bound and the 441-cycle figure hold in
  the four-iteration mode.
* The testbench's predictor of the mode rule cannot see drops at decode
  start from the ports. It marks a start of frame whose fate depends on one
  as unsure and scores it as an ordinary frame, so the tests that need an
  exact answer (``mode_change``, ``mode_change_stall``, ``mode6_presetn``,
  ``mode6_close_starts``, ``ctrl_bytes``) check that no case was unsure. The
  schedule predictor of the traffic tests also marks as unsure, and the tests
  avoid, a start of frame in the cycle in which its set is launched or
  dropped, and a decode start while egress makes its last reads of the set.
* ``mode6_early_weight`` still searches random frames for stops in the
  halves of each of w_1 to w_5. It succeeds on its listed seed (1210), but
  another seed can miss a weight and fail without a fault in the design.
* The schedule prediction of the system checker rests on two figures that
  the specification does not give. A set counts as read by egress only once
  its last output beat is taken and as unread until beat 95 is taken, and the
  drop tests' sink keeps decode starts out of that window, so a decode start
  during egress's last reads of a set is not tested at system level. A
  frame's last LLR beat is taken to reach the decoder within 64 cycles of its
  last symbol beat when no next frame follows. Tests that run off the
  line-rate pattern or with resets (``rx_loop``, ``rx_sys_commit``,
  ``rx_commit_every_group``, ``rx_resets``, ``rx_dec_writes``,
  ``rx_presetn_sof``, ``rx_mode6_rate``) run without it and check that no
  frame is dropped. Off the pattern a start of frame is known only within 40
  cycles, and the channel a frame takes then becomes too uncertain to decide
  later decode starts. The drop tests do not pin the slot phase: with the
  checker's slot count moved 8 cycles late, ``rx_info_drops`` still passed
  (seed 991), because the sink keeps every decode start clear of the reads of
  its set, and each drop then follows from whether those reads end before or
  after the whole decode window. The prediction does not hold for every seed:
  ``make top TEST=rx_info_drops SEED=7`` stops as not predicted at the decode
  start of seq 27 (slot starts 4669 and 4685), where the channels of earlier
  frames are known only as ranges, because each frame's beat 127 is known only
  to within the cycles before the next frame's first beat. Seeds 991, 992 and
  8 (hard build) pass.

* Under Verilator, ``make coverage`` runs of ``rx_gaps_many`` (seeds 977
  and 978 hard) and ``rx_mode_commit_stall`` (seed 990, hard) stop with
  "not predicted" in the system checker: a decode start whose window covers
  a slot start (cycles 1245 to 1261, 4669 to 4685 and 6141 to 6157) may start
  or drop as far as the checker can tell, the case that seed 7 of
  ``rx_info_drops`` shows in the simulator. Verilator draws other random
  streams from the same seeds, so these runs meet it where the simulator's do
  not, and the simulator runs of ``make test`` pass. The three runs are
  listed in ``dv/tests/known_failures.txt``, so that ``make coverage`` leaves
  them out of its verdict and its figures. ``rx_gaps_many`` passed under
  Verilator before the checker predicted drops. The fix is a stimulus that
  keeps each frame's last beat within one slot, or a checker that follows
  both outcomes of such a start.
* The frame-store banks (``mgw_fbuf_bank``, one frame set with 96 RAM
  macros and 49,152 ports) did not finish layout: global placement stalled
  for 28 minutes because every RAM data net ends at a port and crosses the
  macro array. On a second attempt the banks were laid out at reduced size,
  one channel bank and one state bank (``mgw_ram_ch``, ``mgw_ram_st``), and
  both pass.
* The frame store does not pass layout, a miss of release 1.0 that the
  rework of its control distribution (commit 4d723d0) has narrowed but not
  closed. Every figure below is at WC and 1876 ps, and doc/layout.rst (Not
  laid out) gives each run.

  - The hard build's read network (``make pnr-mgw_fbuf_rd_hard``) now meets
    setup and hold after clock tree synthesis (+171.1 ps, hold +5.4 ps) and
    after global routing (+99.9 ps, hold +0.5 ps), where it missed by
    -774.7 ps before, but its run was stopped in detailed routing for time,
    with 93 routing-grid edges still short of tracks, so it has no routed
    figures and no proof.
  - The soft read network (``make pnr-mgw_fbuf_rd``) no longer has a worst
    path from a request port or ``rst_n``. It was -619.3 ps after placement
    (-2523.8 ps before) and -867.0 ps when the repair after clock tree
    synthesis was stopped for memory (16 GB) and time. Its worst paths are
    data that crosses the die through the combinational rotator and
    transpose, from an output register to its port and from a set copy to
    the select registers of its slice. A register stage at the far side of
    each crossing would be needed, and no second attempt was run.
  - The hard build's whole frame store (``make pnr-mgw_fbuf_hard``) was
    -1289.0 ps after placement and -1507.1 ps when stopped in the hold
    repair after clock tree synthesis. Its worst paths now run from the
    request ports through the set decode, the address skew and the mask
    with ``rst_n`` to the RAM control registers of all 128 macros across the
    1,080 um die (``rd_next_tag`` to ``st_addr_reg``, and the RAM enables).
    Registering each request in every bank and decoding it there needs a
    cycle that the 441-cycle latency does not have, unless the requests are
    made a cycle earlier. No second attempt was run.
  - The write network (``make pnr-mgw_fbuf_wr``) routes with no unrouted net
    and no DRC violation but misses setup by -27.5 ps at 31 endpoints, from
    a bank's stripe amount port through a buffer chain to the ingress
    rotator and ``ch_data_reg``. A second attempt with a stretch of the die
    edge per bank made it worse (-475.6 ps after clock tree synthesis) and
    was taken out. Registering the amount in the network, one copy for each
    rotator level and slice, would take the ingress write a cycle later.

  The soft frame store as a whole and the full top level have not been laid
  out, and the soft read network's global routing needs nearly the whole
  machine's memory.
* The frame store's bank copies of ``rst_n`` release the network and RAM
  controls a cycle after ``rst_n`` rises, so the frame store takes no request
  in that cycle. No unit makes one then, because every request follows a
  filled frame, and ``mgw_fbuf_chk`` asserts it (``a_idle_after_reset``), but
  a unit that could request at once after reset would lose its request. The
  requests are masked with ``rst_n`` before they fan out, so none made in
  the first cycle of a reset reaches a RAM.
* The lane-control copies of the read network reset from ``rst_n`` directly,
  with the central tag, which adds 208 loads to that net in the lanes'
  region. The checker compares them with the tag only while
  ``eng_in_valid`` is high.
* The ingress stripe copies load on ``stage_valid_reg`` through an enable,
  so that register and the stripe source still reach all 16 copies across
  the die in one cycle. Loading the copies every cycle would take the enable
  away and give the same value in every write cycle.
* The read network's channel and state loops (``g_ch``, ``g_st`` in
  ``mgw_fbuf_rd.v``) instantiate the one slice module at two widths with the
  same wiring, and the register of ``rst_n`` per bank stands in three files
  (``mgw_fbuf.v``, ``mgw_fbuf_rd.v``, ``mgw_fbuf_wr.v``). Neither was folded
  further, because the layouts, proofs and planted-fault rows of these
  blocks were run on this RTL.
* The demapper input gearbox's registered take relies on the output stage's
  advance being its predicted advance of the edge before, which
  ``mgw_dm_in_chk`` asserts (``a_advance_follows``). In the hard netlist of
  commit 8e52937, ``head_first_reg`` reaches the table-copy load enables
  through an inverter of the smallest size with a slew of about 2.5 ns, and
  the path still meets by +61.9 ps.
* ``dm_resync_no_table`` checks the number of whole frames out after a cut
  that was not drained against a lower bound of the testbench's own (30 to
  40 beats still inside the demapper), not a figure of the specification,
  and under backpressure only the upper bound.
* The built frames of ``mode6_iters`` and ``mode6_writes`` all use the
  scale 0x10 except where the SCALE register is the change under test.
* The ingress and egress are laid out whole, past 40,000 cells, because the
  beat width is a fixed definition in ``mgw_defs.vh`` and they have no
  reduced size.
* Hold slack is thin in some blocks after layout, because every input port
  has a minimum delay of 0: at the fast corner the scheduler +3.3 ps,
  ``mgw_sabm`` +3.8 ps, ingress +4.2 ps, the demapper's input stage +4.2 ps,
  the encoder +5.1 ps, and the hard 4-lane engine and the demapper's output
  stage +5.4 ps, in the layouts of commits 91bf478, 4d723d0 and d4a9727.
* The fast-corner cell library has an unconditional A-to-Y arc on the XOR2
  and XNOR2 cells that the slow-corner library lacks, and every layout step
  skips it with a warning. The conditional arcs of those cells are still
  timed.
* The platform characterizes the RAM macro at the typical corner only, so
  both layout corners and synthesis use the same macro timing.
* The synthesis estimate stays near zero slack on every deep path, because
  synthesis spends spare slack on area (for example ripple-carry adders), so
  the margin run at 95% of the period (``make synth SYNTH_PERIOD=1782``) is
  the figure that shows margin. Both builds meet it (doc/synthesis.rst).
  Timed as a kept module, the soft lane still shows ``out_ok_reg`` to
  ``out_st`` at -36.6 ps at 1782 ps and -36.7 ps at 1876 ps, against an
  output time that synthesis derives for the lane's ports. The flat netlists
  do not show it, and the routed lane and 4-lane engine meet setup by
  +311.4 ps and +301.5 ps at the slow corner (``make pnr-mgw_lane``,
  ``make pnr-mgw_engine``), so the path was not pipelined.
* The launch decision is not pipelined. The path from
  ``u_ingress.fill_done_reg`` to the frame-store bank enables missed by
  -10.1 ps at 32 endpoints in the soft netlist at 1876 ps (commit 155b08b),
  because the fill flag and the start decision each drove about 85 loads.
  The scheduler now takes its record without the fill flag and a channel
  takes most of it a cycle after its start, and the path meets by +3.1 ps
  (``make synth``, commit 216b222). A register stage would need the frame
  record a cycle before ``fill_done``, which the scheduler's proof and checkers
  do not assume, and the decision must stay in the fill cycle, because the
  441-cycle latency has no spare cycle (see below).
* Three registers still drive more than about 1,000 loads in the soft
  netlist of commit 75f57d5 (``make synth``, ``fanout.txt``). The ingress
  stripe copies (``u_ingress.g_bank[*].stripe_copy_reg``, 2,053 to 3,082
  loads, against 32,777 to 49,120 on one register before) each set the
  selects of one bank's 1,024-bit word in the ingress write rotator, because
  the frame store takes one amount a bank, not one a 256-bit slice. The
  weight bits of a lane's copy of the lane controls
  (``u_fbuf.u_rd.g_lane_controls[*].out_lane_reg``, up to 1,491 loads) reach
  all 256 positions of that lane, which takes one weight at its port and uses
  it in its first stage. The monitor's snapshot take (1,080 loads) stays
  inside the monitor. Each reason is in doc/synthesis.rst, and every path from
  these registers meets the clock in both builds at 1876 and 1782 ps.
* A frame that uses the whole idle allowance and then waits a full channel
  period finishes decoding on its launch cycle, 435 cycles after its start
  of frame, so the 441-cycle latency has no spare cycle in that case. Only
  ``launch_deadline`` reaches it. ``store_late_decode`` makes decodes reach
  egress as they fall due, but only once or twice a run, and the testbench
  cannot see the age of a frame when egress takes it, so there is no cover
  point for that case.
* The fault operators cannot swap the two indices of the column transpose
  or reorder the allocator's abort and start, so those mistakes have no
  planted-fault row. Row m65 is a sign slip in the transpose index instead.
* The two scheduler registers added for timing at 95% of the period
  (``slot_edge_reg``, ``next_chan_reg``) have no planted-fault row of their
  own.
* In egress, the stripe-0 data and the last beat's row-check flag arrive
  with no cycle to spare since the frame store's egress read takes four
  cycles. The egress unit test and checker time both.
* The gate-level runs have no delays and cover one frame per build, so hold
  and setup at the macro pins and the timing of the clock-gate latches are
  left to static timing. Synthesis lint still warns that the clock-gated
  stage registers of the lane and the frame store read path are enabled by
  registers of the same edge. Both simulators and the gate-level netlists
  give the model's results.
* The counter-saturated interrupt and the saturation of the 48-bit counters
  are not tested at the top level, because reaching 2^48 events takes far
  too long in simulation. The register testbench (``tb_regs``) tests them by
  placing counter values directly into the monitor.
* The encoder's input-ready rule is checked cycle by cycle only while the
  output is ready. Under backpressure the tests check the hold rule and the
  data, and the specification gives no timing for the zero rows of a cut
  frame.
* The scheduler proof takes 3.5 to 40 minutes, depending on the load of
  the machine, and dominates ``make formal``.
  The harnesses of ``eg_queue``, ``enc_col`` and ``enc_frame`` name internal
  registers of their units for the induction, so a rewrite of those units
  must update them.
* The text of planted-fault rows m09 and m11 stands more than once in
  ``mgw_ingress.v``, so ``make mutants-reline`` follows them to the nearest
  copy. Both were checked by their surrounding lines.
* With the default weights the early stop rarely fires near the decoding
  threshold (7.98 to 8 halves on average at 4.3 to 4.55 dB Eb/N0), because a
  stored channel value above the weight flips its bit back in every half.
  This limits the power saving of the early stop, not its correctness.
* The channel generators of the model use the C library's ``log`` and
  ``cos``, so the exact LLRs of a seed may differ on another C library.
* ``make synth-demap`` and ``make synth-demap-hard`` still fail on timing
  after two rounds of changes to the input gearbox, though the symbol unit
  meets its cap (27,054 cells soft, 23,390 to 23,461 hard). At commit 8e52937
  the soft netlist misses by -140.1 ps at 4 endpoints and the hard netlist by
  -104.6 ps at 1, from ``s_axis_sym_tvalid`` to the input's ``tready_reg``
  (soft also ``base_go_reg``, -92.8 to -12.7 ps). The best soft figure was
  -69.5 ps at 155 endpoints (commit ebb566e, the first round). The gearbox
  now places every offered beat behind its fill and takes the beat's place,
  the word take and the short-word flag from registers predicted for each
  outcome of the beat, so every slot register meets in both builds, but
  synthesis merges the pick among the four outcomes back into their adders
  and the flush reaches the slot selects through a deep buffer tree. Keeping
  the four outcome nets apart, as the output gearbox keeps its shift, was
  not tried. The runs are in ``synthesis.rst``.
* The 24 slice clock-gate latches are listed among the violators of
  ``make synth-demap`` with a slack of exactly 0 ps from ``rst_n``, which
  the target does not count as failing.
* The synthesis estimate of the demapper misses by 99 ps (soft) and 36 ps
  (hard) at commit 8e52937, against -140.1 ps and -104.6 ps in the netlists
  (see above).
* The demapper's input and output stages are laid out and proved equal at
  their final RTL (commits d4a9727 and 91bf478), and both 4-unit slices at
  commit 8d7567e. The hard build's output stage has never been laid out. The
  register file's row is of commit 8d7567e, and its table-ready rule at
  ``presetn`` (commit 6a07045) changed after it without a new layout.
* The gate-level runs of the demapper (``make gate-demap``,
  ``make gate-demap-hard``, passing on the netlists of commit 8e52937)
  have no delays and cover one group per build.
* ``dm_counter_saturation``, ``dm_stalled_starts``, ``dm_resync_cut_frame``
  and ``dm_point_strobes`` were written for the six points of the
  demapper's RTL that the last full coverage run left not taken (see
  Coverage). A coverage run of the soft build's 29 ``dm_*`` tests alone
  (``make coverage COVERAGE_SELECT='top-dm_.*-soft'``, at commit 294373a
  with the truncated RTL of commit fd31daf), in which all 29 passed, left
  none of them in ``mgw_dm_out.v``, ``mgw_dm_regs.v`` and
  ``mgw_sat_counters.v``, and one branch of ``mgw_dm_in_gear.v`` (line 152)
  not taken, 143 of 144 branches in all. That branch may be one of the two
  cases of a group start while the symbol units stand still, which
  ``dm_stalled_starts`` sends 16 times each with the stall ending at varied
  cycles. The hard build and the full suite have not been measured with
  these tests.
* At the line rate a frame's LLRs take about 139 cycles to reach the decoder,
  within its limit of 143 cycles from start of frame to last beat. With
  three beats left out of frame 0 of a group, or four out of frame 1 or 2,
  the frame spans 143 or 144 cycles and the next start of frame comes 145 or
  146 cycles after its own, so the specification does not decide whether the
  frame is kept, and ``rx_gaps_few`` does not send those cases. ``mgw_demap``
  alone takes any gaps.
* The system checker knows the edge of the decoder's start of frame only
  while the symbols follow the line-rate pattern. At full rate and after
  ``rst_n`` it stops a test with "not predicted" when a decoder register
  write, a commit or ``presetn`` falls in the 40 cycles where the start may
  come, so those cases are tested at the line rate only. Its figures for
  the latency of a frame's last LLR beat (no earlier than the demapper's
  frame latency less one cycle after its last symbol beat, and within 64
  cycles when no frame follows) are the testbench's, because the
  specification gives no latency for that beat. A fault that made the demapper window also decode
  ``paddr[11]`` is not caught, because offsets 0x800 to 0xFFF are unmapped
  in both windows.
* ``.ci/run`` took 76 minutes on a clean clone with eight cores and nothing
  else running (commit 7c996f3), against the aim of about 30 minutes. Its
  coverage and test steps took 76 and 73 minutes side by side, and the
  Verilator builds of the system top took about 34 minutes each
  (verilation alone up to 628 s), ahead of the other coverage builds. That
  run ended with 212 passed and 1 failed, the failure being ``make
  coverage`` on the three runs that are now listed as known failures.
* The constant frame latency of the demapper (14 cycles soft, 12 hard) is
  shown by simulation only. The gearbox proof runs at a group of 4 beats and
  6 words and assumes at most two groups upstream of the output gearbox.
* The demapper's applied table and energies have no reset, because
  ``presetn`` must not change them for a group in flight. They are unknown
  until the first commit, and the table-valid flag discards every group
  before it.
* Synthesis lint warns that ``advance_reg`` in ``mgw_dm_out.v`` drives the
  slices' clock gates and registers of the same edge, as it does for the
  lane and the frame store.
