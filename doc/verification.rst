Verification
============

The decoder is verified at the top level by one SystemVerilog testbench,
``tb`` in ``dv/tb``, that drives ``mgw_top`` through its ports only. Every
expected value comes from the C reference model in ``dv/model``, called over
DPI-C, or from rules of the specification that the testbench implements
itself. Unit testbenches in ``dv/unit`` cover the hardest units on their own,
and a second testbench in ``dv/tb_dm`` covers the demapper and the system top
``mgw_rx``.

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
   * - Schedule predictor
     - Follows the slot starts, channels, frame sets, decode starts and
       launches from the ports and the specification alone
       (``dv/tb/mgw_tb_sched_model.svh``), and decides the fate of every
       start of frame and decode start exactly: kept, dropped for want of a
       set, dropped for its mode, or dropped at decode start. A set that
       egress reads counts as read at a slot start ``S`` when beat 111 of its
       frame was first valid in cycle ``S - 2`` or earlier, and a launch
       frees its set for a start of frame in the next cycle.
   * - Scoreboard
     - Matches each output frame to the oldest outstanding frame with the
       sequence number in its status word. The status word and all 57,121
       information bits must equal the model's. Every frame takes its fate
       from the schedule predictor, so a dropped frame must never leave and a
       kept frame must leave in order.
   * - Latency monitor
     - Checks the cycle in which each frame's first beat is first valid
       against the schedule predictor. That is 441 cycles after the
       start-of-frame handshake (649 in the six-iteration mode), or 7 cycles
       after the previous frame's last beat is accepted when that is later.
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
seed and, for the hard build, the word ``hard``. ``make test`` runs every unit
test and every line of that list, one a core, and ends with a line
``N passed, N failed``. The tests that took the most CPU time in the last run
in the same build folder start first. A run named in
``dv/tests/known_failures.txt`` is reported as a known failure and left out of
the verdict, and each such run stands in the known issues below. You run one
test with:

.. code-block:: sh

   make top TEST=slot_phase SEED=83
   make top TEST=hard_smoke SEED=301 VARIANT=hard
   make unit-fbuf

The testbench takes the test name from ``+TEST`` and reseeds its random
numbers from ``+SEED`` when given. A test prints its progress and ends with
``PASS <name>``, or stops at the first failure with ``$fatal``. Add
``+VERBOSE`` to print every frame as the monitor completes, matches or aborts
it.

Every run of ``make top`` and ``make unit-<name>`` compiles its testbench
again, because every testbench that calls the C model through DPI-C is
compiled per run. The compile takes about 6 s of CPU time for the top-level
testbench and 3 s for the demapper's.

The same testbenches also run in Verilator, which measures line and branch
coverage (see Coverage). The C model takes whole frames as open arrays
(``dv/model/mgw_model_dpi.c``), because a fixed-size DPI-C argument of 65,536
elements is copied element by element in Verilator's generated code and made
its build take hours.

Unit testbenches
~~~~~~~~~~~~~~~~

Each unit testbench runs with ``make unit-<name>`` and is part of
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bench
     - What it checks
   * - ``fbuf``
     - The frame store of both builds against a model of the arrays held in
       bank and lane order. Row and column stripes are read by the engine
       and written back, ingress writes and egress reads use random sets and
       stripes, and every read is checked in the cycle the specification
       gives. A read one RAM cycle before a write of the same store must see
       the old word and one after it the new word. The RAM enables
       (``ch_ram_en``, ``st_ram_en``) are checked every cycle against the
       requests two cycles earlier. ``rst_n`` is dropped in mid-traffic with a
       request of every user, none of which may reach a RAM, and every user
       then requests in the first cycle allowed. The allocator is driven
       through its cases and at random. A third part runs the rotator
       (``mgw_fbuf_rot``) with 5-bit words in both directions over 4,000
       vectors, with the level-8 bit the same for every word, random, and
       set or clear in one word alone. The staircase part writes every tile
       row of 16 blocks, writes back every pair under each pattern of write
       enables, reads every stripe of every pair under each pattern of
       first-decode flags, reads every block through egress, and runs random
       staircase and mixed traffic under the one-user rule of groups. A last
       part runs two chains through the step schedule with their flushes,
       egress copies and a forced-failure slot. The checker holds the
       address of every enabled RAM to the placement rule of both modes.
   * - ``sched``
     - The scheduler's slot starts, decode starts and drops, early stop,
       finished records and status in both modes, against a model of its
       own. The staircase part (``tb_sched_stair_env.sv``) runs about 45
       chains a build with breaks, flushes and chains of one block, and
       checks every read tag, copy command, status and monitor event against
       a schedule it computes from the specification, with ``rst_n`` in
       mid-chain. Chains also start in the flush end's cycle and later,
       behind 0 to 24 aborted blocks, so that the first block takes the old
       chain end's number modulo 8 or 16 before that end has left.
   * - ``lane``
     - The soft and hard lanes on codewords of the channel model with
       errors, ties and zero magnitudes, against the C model, and the early
       flags one cycle ahead of the outputs. Half the codewords take
       different first-decode flags for their two halves, one in eight is a
       forced failure, and the low-half counts are compared with the
       model.
   * - ``bdd``
     - The bounded-distance decoder against vectors from galois
       (``make_vectors.py``).
   * - ``ingress``
     - Framing, scaling, staging in bank order, the fill and the drops,
       with a model of the register file's commit and of the allocator. In
       the staircase mode a chain model of its own checks every cycle the
       drops, framing errors, breaks, ``sc_done`` and block numbers, plays
       the scheduler's flush end, and checks every cell of every block in
       its bank, half and slot: back-to-back blocks, starts at ``P`` and
       ``P + 1``, ``F - 1`` and ``F``, every kind of cut with and without a
       chain, the mode rule with held blocks and ``rst_n`` in mid-chain.
   * - ``egress``
     - Launch, the read of stripe 0 ahead of the launch, backpressure, both
       modes, the status FIFO and the row check on frames of codewords with
       and without a bad row, with a model of the state store's read path in
       bank order. The staircase part (``tb_egress_stair.sv``) acts as
       scheduler and frame store on the specification's step and flush
       timing and computes the rows, syndromes and status itself: 64
       back-to-back blocks at 348 cycles, chains with bad rows, a chain of
       one block and a bad chain start, a stall within the tolerance, beats
       held 700 cycles, random backpressure and ``rst_n`` in mid-chain.
   * - ``enc``
     - Every coded row and column as a codeword of the testbench's own
       GF(2^8) arithmetic, and the framing rules. Staircase blocks are
       compared with the encoder model and every row of
       ``[B_{j-1}^T | B_j]`` is checked as a codeword, with the RAM macro
       models in place.
   * - ``regs``
     - The register file and monitor (``tb_regs``), with counter values
       placed directly into the monitor to reach saturation, and the
       staircase clamp for every value of CTRL byte 0, ENC_CTRL, counters 22
       and 23 and interrupt bits 0 and 5.
   * - ``dm_sym``
     - A soft and a hard symbol unit side by side on 200,000 symbols a seed
       against the model, with every table field driven at its own stage and
       tables that change between single symbols.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``smoke``
     - One low-noise frame decodes to the information that was sent.
   * - ``waterfall_awgn``
     - Random frames on binary-input AWGN at five Eb/N0 values from 4.0 to
       5.2 dB, with gaps and random backpressure. Prints frames,
       uncorrectable frames and bit error rate per point.
   * - ``waterfall_qam``
     - The same on PM-16QAM from 7.8 to 9.0 dB.
   * - ``config_mix``
     - Every combination of N = 1 to 4, window 0 to 4 and early stop on and
       off, changed by a commit written during the frame before.
   * - ``iter_mix``
     - Frames of one to three iterations or with early stop, interleaved
       with four-iteration frames (review case 2).
   * - ``weight_index``
     - Four distinct weights per frame, so that a weight taken from the
       wrong half-iteration changes the output (review case 9).
   * - ``early_stop_equiv``
     - The same frames with early stop on and off give identical decisions,
       status apart from halves and the early flag, and latency (review
       case 3).
   * - ``early_stop_weight``
     - The review's case (l = 4, w = 2, T = (8,4,4,4), one error with
       L = -7), then falling and mixed weights, on and off.
   * - ``corner_ties_zero``
     - The stored-value rule of the model for every input at five scales,
       then frames with equal magnitudes, magnitudes 0 to 2, inputs -32 and
       0, and negative zeros from scales down to 0x01.
   * - ``corner_hr_miscorrect``
     - A row with four weak errors on the support of a weight-6 codeword
       whose other two positions are reliable. ``VETO_ITER1`` rises inside
       the window and stays at zero with l = 0.
   * - ``corner_parity_column``
     - Errors only in column 255, weak (output must equal the sent
       information) and strong (model only).
   * - ``corner_weight_write``
     - Weight writes and commits whose access lands from one cycle before to
       four cycles after a start-of-frame handshake.
   * - ``sets_full_stall``
     - Egress stalls of 50 to 1200 cycles at full input rate. Frames leave in
       order and once, drops are counted, and after recovery six frames
       leave at 441 cycles (review case 6).
   * - ``inv_codeword_success``
     - Model lane results on rows of a product codeword with up to four
       errors: every success is a codeword by the testbench's own syndromes.
       Frames well above threshold decode to what was sent.
   * - ``inv_hr_window``
     - Model lane results keep every position with abs(SR) >= T inside the
       window. Frames with w = 1, T = 2 and l = N = 4 keep the channel sign
       of every information bit with abs(L) >= 3.
   * - ``inv_order_latency``
     - Random gaps, idle cycles, both channels, configuration commits and
       bursty backpressure. Order, uniqueness and latency.
   * - ``inv_codeword_frame``
     - Codeword frames with magnitudes from 0 to 32 and scales down to 0x01
       leave unchanged, with no failure and no uncorrectable flag.
   * - ``reset_rst_n``
     - ``rst_n`` alone when idle keeps registers and counters. In mid-traffic
       it discards the frames in flight. A start of frame and an APB read in
       the first cycle after release are served, and sequence numbers
       restart at 0.
   * - ``reset_presetn``
     - ``presetn`` alone resets registers and counters. In mid-traffic every
       frame still leaves, each with the configuration it started with. An
       APB access and a start of frame in the first cycle after release are
       served.
   * - ``reset_mid_output``
     - ``rst_n`` at output beat 60. The cut frame never resumes, and the next
       frame starts with ``tuser[0]`` (review case 12).
   * - ``framing_errors``
     - Early and missing ``tlast``, a frame cut by a start of frame, exactly
       G and G + 1 idle cycles, a one-beat frame, stray beats and a frame
       that stops. The framing interrupt is raised and cleared.
   * - ``early_sof``
     - Start of frame on beats 1, 64, 127 and random beats (review case 13).
   * - ``idle_overrun``
     - G idle cycles accepted and G + 1 aborted, at the start, middle and end
       of a frame (review case 1).
   * - ``drop_order``
     - An egress stall at beat 5 of a frame causes drops at start of frame and
       at decode start. Frames after the drops leave in order (review case
       10), and the drop interrupt bit is set.
   * - ``corr_counts``
     - Corrected-bit counters equal the model's last-half counts (review case
       11).
   * - ``latency_gaps``
     - Frames with 0 to G idle cycles inside and random gaps between all
       leave after exactly the same latency, at most 448. One frame with
       G + 1 idle cycles is aborted and counted (review case 1).
   * - ``reg_reduce``
     - Scale and weight writes of 0x13, 0xFF and 0x00 read back with their
       three most significant one bits, and a frame decodes with them
       (review case 4).
   * - ``slot_phase``
     - Start of frame swept over all 16 cycles of a slot, in steps of one and
       of three cycles (review case 5).
   * - ``last_half_miscorrect``
     - Four errors in one column, each vetoed in its row, miscorrect the
       column in the last half. The model reports no failure and an
       uncorrectable frame, and the output matches it. Random frames near
       threshold follow (review case 8).
   * - ``regs``
     - Identity, reset values, clamps, byte strobes, read-only and unmapped
       addresses, commit pending, active copies and the interrupt level.
   * - ``target_throughput``
     - Target measurement, see below.
   * - ``target_latency``
     - Target measurement, see below.
   * - ``hard_smoke``
     - One low-noise frame in the hard build.
   * - ``hard_random``
     - Random frames, gaps, commits and backpressure in the hard build.
   * - ``soak``
     - Twelve epochs of 25 frames that mix random register writes and
       commits with extreme values, every kind of framing error, egress
       stalls of 1 to 1500 cycles, random backpressure and one ``rst_n`` or
       ``presetn`` pulse in some epochs. Each epoch ends with every counter
       checked against the limits that the frames seen allow, the sticky
       interrupt bits and the ``irq`` level.
   * - ``hard_soak``
     - The same soak, ten epochs, in the hard build.
   * - ``extreme_b2b``
     - Back-to-back frames that each take a new commit, with weights 0 and
       28, thresholds 0 and 63, window 0 and 4, one and four iterations and
       early stop on and off. ``tready`` must stay high with no drop.
   * - ``sof_first_cycle``
     - A start of frame held through ``rst_n`` is accepted in the first
       cycle after release with sequence number 0, when idle and in
       mid-traffic.
   * - ``info_ready_edges``
     - Back-to-back frames with ``m_axis_info_tready`` low for one to four
       cycles around each first beat and for up to ten cycles around every
       other last beat, across the next frame's launch.
   * - ``framing_edges``
     - Frames cut at beats 1 and 127, the idle allowance used on
       back-to-back frames, a start of frame on the deadline cycle and one
       and two cycles after it, and a one-beat frame that cuts a frame. Each
       section checks its own counts.
   * - ``inv_codeword_every_cfg``
     - Codeword frames with random magnitudes under extreme and random
       configurations, one commit per frame. Every frame leaves unchanged
       with no failure and no uncorrectable flag.
   * - ``hard_codeword_every_cfg``
     - The same in the hard build.
   * - ``seq_wrap``
     - 65,534 one-beat frames, then four frames whose status words carry
       sequence numbers 65534, 65535, 0 and 1.
   * - ``regs_strobes``
     - Unaligned addresses, snapshot registers at zero before the first
       snapshot, and SNAPSHOT, COMMIT and IRQ_STATUS writes without
       ``pstrb[0]``.
   * - ``regs_commit_pulse``
     - A one-cycle pulse on ``cfg_commit`` after CTRL is written, one in the
       access phase of a COMMIT write, and one with nothing to commit. The
       pending bit, the active copies and the configuration that the next
       frame takes follow the reference, in each build.
   * - ``enc_random``, ``enc_random_hard``
     - 40 encoder frames of random information (2, 50 and 98 percent ones)
       with random gaps, random, bursty and ready output, and about one
       malformed frame in five, in each build. Every coded bit, the latency
       rule, ENC_FRAMES and ENC_FRAMING_ERR.
   * - ``enc_throughput``
     - 64 back-to-back encoder frames into a ready output.
       ``s_axis_enc_tready`` is low in exactly the 8 cycles after every beat
       119 and the frames take 8,192 cycles.
   * - ``enc_codeword``
     - All-zero, all-one, diagonal, sparse, dense, random and cut frames.
       Every row and column of every output frame is a codeword by the
       testbench's syndromes, and every bit equals the model.
   * - ``enc_framing``
     - Early ``tlast`` on beats 0, 1, 64 and 118, start of frame on beats 1,
       64 and 119, a start of frame with ``tlast`` that cuts a frame, beat
       119 without ``tlast``, and stray beats before any frame and after a
       complete frame, once with the output ready and once with stalls.
       Each section checks its outputs, ENC_FRAMING_ERR, ENC_FRAMES and
       IRQ_STATUS bit 4 with the ``irq`` level.
   * - ``enc_reset``
     - ``rst_n`` at encoder input beat 40 while the decoder carries traffic,
       an encoder start of frame and an APB access in the first cycle after
       release, then a reset at encoder output beat 60 (review case 7).
   * - ``enc_reset_held``
     - ``rst_n`` while a cutting start of frame is held, during the parity
       beats (beat 127 taken on the reset edge counts as sent), while the
       output is stalled with a beat held, and before a one-beat frame from
       a cutting start of frame with ``tlast`` has gone out. No row of an
       abandoned frame appears after release, and the counters keep the
       framing errors counted before the reset (review case 16).
   * - ``reset_pulse``
     - ``rst_n`` low for exactly one cycle in mid-traffic on both
       datapaths, during input, decoding and output, and once while both
       outputs hold a beat under backpressure. Every frame out is compared
       with the models, and after the pulses both datapaths carry new
       frames with all counters checked. Both builds run it.
   * - ``reset_read_sweep``
     - ``rst_n`` low for 1, 2 and 3 cycles at each of the 32 offsets from
       the cycle after beat 127 of a frame, so across its last stripe write,
       its decode start and its first reads, with traffic on both datapaths
       and backpressure about one round in three. The ready and valid
       flags under and after each pulse, the order and latency of the
       frames sent after each release, and every frame counter up to the
       edge that sampled ``rst_n`` low are checked. Both builds run it.
   * - ``enc_loopback``, ``enc_loopback_hard``
     - Encoder output into ``s_axis_llr`` without noise and on BI-AWGN at
       4.60 dB (soft) and 5.40 dB (hard). The decoded information equals the
       encoder input where the model decodes the frame, and the model's
       result otherwise.
   * - ``degree_cases``, ``hard_degree_cases``
     - Every row carries one planted case: no error, one error (also at
       positions 0, 254 and 255), two errors (one at 255), three weak errors
       that need the retry, three errors tied in magnitude with a clean
       position below or above them, four errors and zero magnitudes, with
       windows 1 and 2, back to back and alone.
   * - ``hidden_rows``, ``hard_hidden_rows``
     - A weight-six codeword is added to one row, or to two rows at the same
       columns, so the rows look clean and only the column decoders correct
       them with one or two flips a column. The model must stop after 3
       halves with the early flag set.
   * - ``store_row_check_pairs``
     - Two columns 85 or 170 positions apart miscorrect in the last half, so
       every damaged row has two errors with S3 = 0 and even parity and only
       S1 marks it. The model must give no failure, the uncorrectable flag
       and both errors left in every information row.
   * - ``store_queue_status``
     - Frames of 2, 4, 6 and 8 halves in turn queue behind four output
       stalls of 200 to 300 cycles. At least 8 of 16 frames come out and at
       least 2 are delayed behind a stall.
   * - ``store_late_decode``
     - 32 four-iteration frames that each use the whole idle allowance, with
       the start-of-frame phase stepped through the slot and the output
       ready 60% of the time, so that decodes reach egress when they fall
       due while egress is busy.
   * - ``launch_deadline``
     - 32 frame pairs aligned to the 32-cycle channel period, the second of
       each using the whole idle allowance after a gap of 0 to 31 cycles, so
       a frame's last write-back lands in the cycle before egress reads its
       first stripe. Every frame must leave after exactly 441 cycles.
   * - ``irq_sources``
     - Each interrupt source raised on its own (uncorrectable frames, an
       early ``tlast``, drops behind a stalled egress, a one-beat encoder
       frame), IRQ_STATUS compared after each step, then one enable bit at a
       time with the ``irq`` level, and one bit cleared with the others kept.
   * - ``scale_saturation``, ``scale_rounding``
     - Scale and LLR pairs whose product lands exactly on the saturation
       limit, and on either side of a threshold after rounding. Each frame
       holds a forced row miscorrection, so a one-step error of the stored
       value changes the veto count.
   * - ``spec_lr_search``
     - Crafted rows put the least reliable bit at ties of about 20 positions,
       at positions 0, 254 and 255, at opposite-sign ties and at positive and
       negative zeros, so that attempt B succeeds only when the lowest index
       is chosen. Four noisy frames with small weights follow.
   * - ``spec_thresholds``
     - Each threshold T_1 to T_4 one below, at and one above a value where
       the model's result changes on both sides, and the top of the range
       with w = 28 and T = 34, 35, 36 and 63.
   * - ``spec_veto_window``
     - Every combination of attempts A and B, decoded or vetoed, inside and
       outside the window, then one frame with windows 0 to 4. VETO_ITERk
       must be zero above the window and nonzero at its last iteration.
   * - ``spec_scale_one_two``, ``spec_scale_three_even``,
       ``spec_scale_three_odd``
     - For scale 0 and every scale with one, two or three one bits, each raw
       LLR from -32 to 31 is probed against a rival of equal stored
       magnitude, so a rounding or saturation fault moves the least reliable
       pick.
   * - ``spec_status``, both builds
     - Frames that run 2 to 8 halves, a frame in which every codeword fails,
       and information patterns that mark rows 0, 1, 237 and 238 and columns
       0 and 238, under random and burst backpressure. Every status field is
       checked by its rule.
   * - ``spec_regs_monitor``
     - Reserved addresses, byte strobes, snapshot holding, commits and
       shadow writes from two cycles before to one after a start of frame, a
       commit taken by an aborted frame, a frame started during ``presetn``,
       the mask and clear rules of each interrupt bit, and transfers across
       both resets.
   * - ``stop_every_half``, both builds
     - Frames built in the model to stop early after each half from 1 to 7,
       each half reached twice in random order and half 1 once more by a
       codeword, and a frame that needs all eight halves. The halves and
       early flag of every status word are checked, and ``mgw_set_use_chk``
       asserts that no frame-store RAM of the frame's set is enabled in a
       skipped half and that every half that runs reads all 16 channel banks
       (review case 26).
   * - ``decode_last_reads``, both builds
     - A frame is held on beat 110 so that its beat 111 is first valid from 6
       to 3 cycles before the first slot start that the next frame into the
       same set can take, and 12 and 13 cycles after it. The next frame
       must start at the first slot start, move to the second or be dropped
       at decode start, as the read rule of the specification gives.
   * - ``set_free_edges``, both builds
     - A start of frame in the cycle in which a launch frees the set it
       needs, which must find the set busy, and one in the cycle after,
       which must find it free.
   * - ``spec_iters_early``, both builds
     - Mixed frames with 1 to 4 iterations, early stop on and off, at every
       slot phase, must give equal decisions, status and latency. A row that
       swings between two codewords must run every half. In the hard build
       the results must not depend on the soft settings.

Six-iteration mode tests
~~~~~~~~~~~~~~~~~~~~~~~~

These tests run in both builds. The testbench follows the mode of every
frame from the registers it predicts, so the idle allowance, the latency and
the launch are checked by the frame's mode in every test. The schedule
predictor gives every start of frame its fate, and the tests compare the
surviving frames, by sequence number, with the output and with FRAMES_IN,
DROP_SOF, DROP_DECODE, FRAMING_ERR and FRAMES_OUT.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``mode6_throughput``
     - 64 frames of six iterations with starts of frame 192 cycles apart,
       once with the beats back to back and once spread at two thirds of a
       beat a cycle: ``tready`` never falls, no drop, every frame exact at
       649 cycles.
   * - ``mode6_latency``
     - 24 frames with N = 1 to 6, early stop on and off, gaps inside frames
       up to the allowance of 96 and starts 192 to 260 cycles apart: every
       frame leaves after exactly 649 cycles (review case 25).
   * - ``mode6_iters``
     - Every N from 1 to 6 against every window from 0 to 6 on random
       frames (the hard build every N with early stop off and on). Built
       frames then fail in iterations 5 and 6, with vetoes in the soft build,
       and stop early after each of halves 1 to 10. Each stop is sent again
       without early stop and must give the same decisions after all 2N
       halves, and once more with N = 6 and every later weight equal to the
       weight of the stop's half, which must still stop.
   * - ``mode6_early_weight``, soft build
     - Frames built to stop early after each count of 2 to 11 halves, in
       the halves of each of w_1 to w_5, sent with w_6 below every other
       weight: each must run all twelve halves.
   * - ``mode6_stop_every_half``
     - ``stop_every_half`` in the six-iteration mode, with a stop after each
       half from 1 to 11 and a frame that needs all twelve halves.
   * - ``mode6_smoke``
     - One low-noise frame with six iterations, decoded exactly at 649
       cycles. It is also the six-iteration smoke test of ``make gate``.
   * - ``mode6_stall``
     - Egress held for 120 cycles inside the first of eight six-iteration
       frames 192 cycles apart: the next frame waits for its predecessor's
       last beat, the others leave at 649 cycles, and nothing is dropped.
   * - ``mode6_idle_overrun``
     - Six-iteration frames with exactly 96 idle cycles after beats 0, 63
       and 126 and scattered, which are decoded exactly at 649 cycles, and
       frames with 97 there and scattered, 136 after beat 126, and one that
       stops after beat 126. Each overrun is a framing error: the frame is
       aborted, FRAMING_ERR and IRQ_STATUS bit 1 follow it, and the frames
       that leave are the kept ones by sequence number. A start of frame in
       the cycle after an overrun starts a new frame.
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
   * - ``ctrl_bytes``
     - CTRL written byte by byte with and without the mode bit, read back,
       ACT_CTRL after a commit and a decoded frame each time, including a
       byte-0 write that clears the mode bit after N = 6 (review case 23).
       Every start of frame of the test must be kept.
   * - ``mode_change``
     - A mode change each way by commit under line-rate traffic: the
       predicted drops by sequence number, order and latency of every frame
       that leaves, the first frame of the new mode exact, and a start of
       frame in the cycle in which the last old frame leaves (review case
       22).
   * - ``mode_change_stall``
     - A mode change with egress stalled and all four sets full, then
       recovery: drops for the mode, for lack of a set and at decode start.
   * - ``mode6_presetn``
     - ``presetn`` in six-iteration traffic returns the configuration to the
       four-iteration reset values. Starts of frame are dropped until the
       last six-iteration frame has left, and the first four-iteration
       frame leaves after it at 441 cycles. An access and a start of frame
       in the first cycle after ``presetn`` ends (review case 22).
   * - ``mode6_rst_n``
     - ``rst_n`` in six-iteration traffic, three times, with an access and a
       start of frame in the first cycle after it ends. The first frame
       after the reset runs in the mode of its configuration.
   * - ``mode6_close_starts``
     - Starts of frame closer than 192 cycles in the mode: the drops at
       start of frame and at decode start that the predictor gives, by
       sequence number, order kept.
   * - ``rx_mode6_rate``
     - ``mgw_rx`` in the six-iteration mode at 49 symbol beats in every 120
       cycles: no drop, every frame exact.
   * - ``rx_mode_commit``
     - A system commit that changes the decoder's mode, each way, under
       traffic: frames dropped from the group start until the decoder is
       empty, by sequence number and counters, the first frame of the new
       mode exact (review case 24).
   * - ``rx_mode_commit_stall``
     - ``rx_mode_commit`` with the output ready in 65% of cycles at random:
       the drain lasts until the last old frame's last beat is taken, and
       the drops for the mode, for want of a set and at decode start are
       predicted by sequence number and counters.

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

Staircase-code mode tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The staircase tests (``sc_*``) run on the same testbench with a staircase
environment (``dv/tb/mgw_tb_sc.svh``) in place of the frame scoreboard. Its
source sends blocks of 32 beats with idle cycles inside and between them,
within the allowance or past it, and every kind of cut block. Its timing
model follows the specification from the ports alone: block starts, chains
and their breaks, the step starts ``T_k``, the flush and its end ``F``, the
copy cycles ``C_j``, the store slots and their holders, the launches and
the held count of the mode rule. It decides the fate of every start of
frame (kept, dropped in a flush, dropped for its mode) and of every kept
block (sent, or dropped at its copy), and pushes every completed block of a
chain into the staircase model (``mgw_sc_push``, ``mgw_sc_end_chain`` at
the break). The scoreboard compares all 14,208 information bits and the
status word of every block that leaves with the model, the first beat with
``max(t0 + 348, a + 1)``, and the counters after the test drains. The port
checker ``mgw_sc_port_chk`` (``dv/checkers/mgw_sc_port_chk.sv``) checks the
output format of every block beat, single in-order output and the latency of
every block whose predecessor had left. The tests run in both builds unless
noted.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``sc_smoke``
     - Twelve noisy blocks back to back, ended by a timeout.
   * - ``sc_targets``
     - One chain of 256 blocks back to back, then 256 blocks at the line
       rate with gaps, with a commit of new N, window, weights and
       thresholds every 16 blocks: ``s_axis_llr_tready`` never low, no
       block dropped, 348 cycles for every block.
   * - ``sc_config_mix``
     - A commit before every block, so that one chain runs every N from 1
       to 4 with every window from 0 to 4.
   * - ``sc_codeword``
     - Chains that are staircase codewords, with magnitudes 1 to 31, 1 to 3,
       20 to 31 and 0 to 1, leave unchanged.
   * - ``sc_hr_window``, soft build
     - With w = 1, T = 2 and N = l = 4, every bit with a stored magnitude of
       3 or more keeps its sign.
   * - ``sc_breaks``
     - Chains of 1, 2, 3, 5, 7 and 9 blocks ended by a timeout, an early
       ``tlast``, a missing ``tlast``, a cutting start of frame and an
       overrun, starts of frame dropped in each flush, and an aborted first
       block that breaks nothing.
   * - ``sc_flush_edges``
     - Beat 31 at ``t0 + 39`` in every other block (steps 48 and 32 cycles
       apart), starts at ``t0_e + 40`` and ``t0_e + 41``, and at ``F - 1``
       and ``F``.
   * - ``sc_single_block``
     - Chains of one block ended by a timeout and by an abort leave with the
       channel signs, no decode and the uncorrectable flag (review case 30).
   * - ``sc_row_check``, soft build
     - A miscorrection in a block's last decode that only the row check of
       its pair can see (review case 32).
   * - ``sc_egress_stall``
     - Two stalls of 130 cycles at the line rate drop nothing and the
       latency returns to 348. Two stalls of 700 cycles drop blocks at their
       copy, some behind dropped blocks, and order is kept (review case 31).
   * - ``sc_mode_change``, ``sc_mode_change_stall``
     - Changes between the staircase, four- and six-iteration modes each way
       under traffic, the second with egress held 100 to 300 cycles at each
       change: the drops of the mode rule, order and latency.
   * - ``sc_mode_edges``
     - A start of frame of the other mode in the cycle the last frame or
       block leaves and in the next, each way.
   * - ``sc_commit_edges``
     - A commit in a block's start-of-frame cycle and the cycle before, and
       CTRL written in the cycle a pending commit is taken.
   * - ``sc_resets``
     - ``rst_n`` at random points of chains, flushes and output with a block
       in the first cycle after, and the frame counters across it.
       ``presetn`` in mid-chain with a CTRL read in the first cycle after.
   * - ``sc_corners``
     - Zero LLRs and ties, and errors confined to columns 111 to 127.
   * - ``sc_random``
     - 300 blocks with random gaps, timeouts, aborts, commits, and random
       then burst backpressure that drops blocks at their copy.
   * - ``sc_chain_reuse``
     - Blocks 0 to 2 ended by a timeout, then 7 (and, after ``rst_n``, 15)
       starts of frame aborted in consecutive cycles from ``F`` before a
       chain of three. Then 0 to 24 aborted blocks between noisy chains of 2
       to 5 blocks, so that the next chain's first block takes every number
       ``e + m`` mod 16, once with its start of frame in ``F``, and some with
       egress held 20 to 60 cycles. Every chain end has fails and
       corrections, and every block leaves once, in order and on time, with
       the model's status word.

The encoder tests (``enc_sc_*``) compare every coded bit with the encoder
model (``mgw_enc_sc_block``) and check every row of ``[B_{j-1}^T | B_j]``
as a codeword with the testbench's own GF(2^8) arithmetic, with the latency
of 3 cycles for every beat and the cycles of ``s_axis_enc_tready`` low that
the framing rules give.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``enc_sc_throughput``
     - Back-to-back blocks with the output ready: ``s_axis_enc_tready``
       never low after the first block of the mode, 3 cycles for every beat
       (review case 33).
   * - ``enc_sc_gaps``, ``enc_sc_random``
     - Random chains with gaps inside and between blocks.
   * - ``enc_sc_backpressure``
     - Random stalls of ``m_axis_enc``.
   * - ``enc_sc_cut``
     - Early ``tlast``, a start of frame inside a block and a missing
       ``tlast`` inside chains: the cut block is completed with zero rows and
       the next block is encoded against it (review case 29).
   * - ``enc_sc_reset``
     - ``rst_n`` in mid-block with an access in the first cycle after, and
       the chain restarting from a zero block.
   * - ``enc_sc_mode``
     - Mode changes each way, back to back and idle, with the chain
       restarting from a zero block at every change into the mode.
   * - ``enc_mode_ready``
     - Mode changes each way with the old mode's last output beat held for
       0 to 12 cycles and the new start of frame accepted in one of those
       cycles or in the cycle the beat is taken. ``s_axis_enc_tready`` is
       checked in every cycle from the start of frame to the first cycle in
       which it must be high again, with the cycle of the new mode's first
       beat and every coded bit, in each build.
   * - ``enc_sc_stall_sweep``
     - One case a block inside chains: gaps of 1 to 8 cycles before each
       beat, stalls of ``m_axis_enc`` of 1 to 6 cycles from each beat, and
       every gap with every stall at the same beat. ``tlast`` on beats 0 to
       30 with the next start of frame waiting at the closed input or 0 to
       5 cycles after it opens, and a start of frame on beats 1 to 31 after
       0 to 5 idle cycles or with ``tlast``. Both again at each beat with
       stalls of 1 to 6 cycles on the first zero row. Idles of 100 to 257
       cycles, mode changes each way, and ``rst_n`` at eight points with the
       beats sent before it checked.
       Every beat is compared with the model, its latency checked when the
       output was ready, and ``s_axis_enc_tready`` checked in every cycle,
       except that it may stay low longer after a cut under stalls. The
       mismatches are counted and the first twelve printed.
   * - ``enc_sc_soak``
     - Random staircase chains of 1 to 160 blocks between product frames,
       with ``ENC_CTRL`` written between, inside and just before frames.
       Early ends, cuts, missing ``tlast``, one-beat frames and beats
       outside a frame, input gaps and output stalls mostly of 1 to 4 cycles
       and rarely of 100 to 400 (often on the first beat of a 4-beat group),
       and ``rst_n`` in about one frame of 500. Every beat is compared with
       the model, with its latency and the ``s_axis_enc_tready`` windows
       checked where the output was ready, and the encoder counters and
       ``ENC_CTRL`` read back 40 times a run (5,000 frames soft, 10,000
       hard).
   * - ``enc_sc_decode``
     - Encoder to decoder without noise across cut blocks, every block
       exact (review case 29).
   * - ``enc_sc_loopback``
     - Encoder, channel and decoder near the threshold, the decoded
       information equal to the encoder's input.

The system tests (``rx_sc_*``) run ``mgw_rx`` with the demapper cutting
each group into 12 blocks. ``rx_sc_line_rate`` sends symbols at the line
rate (49 beats in 80 cycles): ``s_axis_sym_tready`` never low, no block
dropped and every block exact against the demapper and staircase models.
``rx_sc_commits`` makes system commits at random times, among them commits
that change the decoder's mode to and from the staircase mode, and checks
that every block is decoded with a table and a configuration of one commit
and that the drops follow the mode rule.

The staircase model is checked by ``make model-check``
(``dv/scripts/check_sc_model.py``) against a Python staircase decoder whose
lanes are galois's BCH codec on the same schedule: chains of 1 to 20
blocks, soft and hard, codeword chains, chains of one block, every N with
every window, and the floating-point decoders. The encoder model is checked
against galois row by row (``dv/scripts/check_enc_sc.py``).

Demapper tests
~~~~~~~~~~~~~~

The demapper has its own testbench in ``dv/tb_dm`` (top ``tb_dm``). Tests
named ``dm_*`` run on ``mgw_demap`` alone and ``rx_*`` on ``mgw_rx``, and every
test in the list runs in both builds. The scoreboard follows groups,
resynchronisations and commits as the specification gives them, predicts
every LLR (or hard bit) from the C model with the table in force at the group
start, and compares every beat on ``m_axis_llr`` bit for bit, ``tuser`` and
``tlast`` included.

In ``mgw_rx`` a system checker predicts each frame's LLRs the same way,
decodes them with the decoder model and the settings in force at the frame's
start, and compares every information bit and status word. It places every
LLR beat at the decoder by the specification's timing rule (``Demapper
timing``, with the symbol units' holds), so the start of frame and beat 127
of each frame are exact for any input pattern while the sink is ready. It
applies decoder register writes, commits, the strobe of a system commit and
``presetn`` to those edges with the collision rules of the specification,
and at a resynchronisation keeps the LLR beats that the cut rule lets leave.
It also predicts the frames that the decoder aborts, which are the frame cut
by a resynchronisation and a frame whose LLR beats span more than the idle
allowance.

In every system test the checker also predicts the decoder's schedule from
the ports (``mgw_rx_check.svh``). It counts slot starts from the release of
``rst_n``, gives each kept start of frame the set at the fill pointer, and
takes the decode start at the first of the two slot starts that follow whose
channel is free and whose set egress has read (beat 111 of the reading frame
first valid two cycles before the slot start or earlier). Each drop is
predicted by sequence number, the frames that leave must come in the
predicted order, and DROP_SOF, DROP_DECODE, FRAMES_IN and FRAMES_OUT must
match. ``rx_info_drops`` steers beat 111 to be first valid two and one
cycles before a waiting frame's slot start, so both outcomes at that edge are
reached, and row m392 of the planted-fault table moves the checker's slot
phase by 8 cycles to show that the phase is pinned.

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
       frame position is constant and at most 16 cycles (``LAT_DM``, 15
       cycles soft and 13 hard).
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
       place or two, and frames at the edge of the idle allowance, whose LLR
       beats span 143 cycles (kept) or 144 (aborted), both reached. The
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
gearboxes' fill bounds, commit timing, energies, picks, counters and
interrupts, and the range of every LLR. ``make formal-dm_gearbox`` proves,
without a depth bound, that both gearboxes pass every item once and in order
at a group of 4 beats and 6 words, with the real buffer sizes, group starts,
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
that took longest in the last run in the same folder (``times.txt``). A build
verilates in one job slot and takes its compile slots only once verilation
has finished. When the run shares job slots with other steps, every job also
waits for free memory, and the frame-store bench reserves 19 GB for its
translation and 12 GB for its compile before they start. The target merges the coverage data of all runs, keeps the points
of ``rtl/`` and prints the line and branch figures, then every cover point by
name with its count. A source point counts as covered when any instance in
either build reached it.

The target fails when the line or branch figure is below 90%, when a build or
run fails, when a run leaves no coverage data, or when an exclusion matches
nothing. It also fails on a missed cover point, unless the point is listed
in ``dv/coverage/cover_misses.txt`` with the reason it cannot be hit. A
listed point is printed with its reason, and a listed point that the run
hits fails the target until its line is removed. A line without a reason
fails any run, and a listed name that is not a cover point fails a full run.
A run listed on a line ``coverage NAME`` of ``dv/tests/known_failures.txt``
is reported as a known failure and left out of the verdict and the figures.

``COVERAGE_SELECT`` limits the runs to a regular expression of run names (for
example ``top-smoke``), which is useful for debugging only, because the
figures then cover part of the suite. A selected run prints every cover point
but judges only those that match the regular expression ``COVERAGE_POINTS``,
and it fails when that matches no point. Without ``COVERAGE_POINTS`` it judges
none, and ``COVERAGE_POINTS`` without ``COVERAGE_SELECT`` is refused, because
a full run judges every point. To check that a test hits a point, you run for
example:

.. code-block:: sh

   make coverage BUILD=build/cov COVERAGE_SELECT=top-mode6_idle_overrun-1214-soft \
     COVERAGE_POINTS=framing_idle_exceeded

The results are left in ``build/cov/coverage``.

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
reason. Only generated constant tables and defaults that a checker asserts
are never taken may be excluded, and the file gives the reason of each. The
only exclusions are the three generated tables of the BDD
(``rtl/mgw_bdd_*_rom.v``), whose entries are each reached by one syndrome
value alone and whose results ``tb_bdd`` checks against galois. A figure below
90% is raised with new tests, never with new exclusions. No cover point is
listed in ``dv/coverage/cover_misses.txt``.

The lane is built once per build as a Verilator library, and its wrapper
replaces ``rtl/mgw_lane.v`` in the top-level testbench and in the system top,
so that its code is compiled once instead of sixteen times in each. The
demapper's slice of four symbol units is built the same way and linked by
both demapper testbenches, because with coverage on Verilator writes the
symbol unit's code once for each of its 96 instances. The lane
checkers and cover points run inside the library. Each testbench is verilated
first and its C++ compiled after, because Verilator's own build keeps its
process, up to 4 GB, for the whole compile. The C++ is compiled with ``-O1``,
except that of the unit testbenches, which is compiled with ``-O0`` because
each of them runs for about a second.

The last full run (``.ci/run`` at commit 37d95d3) gave the following, with
the frame-store unit bench (see Known issues).

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Lines of ``rtl/``
     - at least 90%
     - 96.3%
   * - Branches of ``rtl/``
     - at least 90%
     - 99.7%
   * - Cover points
     - every point, or listed with its reason
     - 282 of 282, none listed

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
     - Each drop cause and framing error in the six-iteration mode.
       ``mode6_idle_overrun`` takes the idle overrun.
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
   * - ``sc_chain_iters_1`` to ``sc_chain_iters_4``
     - Ingress
     - A block of a chain with each iteration count
   * - ``sc_decode_1_vetoed`` to ``sc_decode_4_vetoed``
     - Scheduler
     - A veto in each decode of a pair (soft build)
   * - ``sc_break_early_tlast``, ``sc_break_sof_cut``,
       ``sc_break_missing_tlast``, ``sc_break_overrun``,
       ``sc_break_one_beat_block``, ``sc_break_timeout``
     - Ingress
     - A chain broken by each cause
   * - ``sc_chain_of_one_block_abort``, ``sc_chain_of_one_block_timeout``,
       ``sc_forced_slot``, ``sc_forced_block_copied``
     - Ingress, scheduler
     - A chain of one block ended each way, its forced-failure slot and its
       copy
   * - ``sc_flush_drop``, ``sc_flush_drop_last_cycle``,
       ``sc_chain_at_flush_end``
     - Ingress
     - A start of frame dropped in a flush and in its last cycle, and a
       chain begun at ``F``
   * - ``sc_egress_drop``, ``sc_egress_drop_behind_drop``,
       ``sc_egress_stall``
     - Egress, top
     - A block dropped at its copy, one dropped behind a dropped block, and
       a stall of ``m_axis_info`` in the mode
   * - ``sc_mode_change_4_to_stair``, ``sc_mode_change_stair_to_4``,
       ``sc_mode_change_6_to_stair``, ``sc_mode_change_stair_to_6``,
       ``sc_drop_mode_of_stair``, ``sc_drop_mode_behind_stair``
     - Ingress
     - Each mode change into and out of the staircase mode, and a start of
       frame dropped for its mode each way
   * - ``ctrl_clamp_staircase``, ``commit_to_staircase``,
       ``commit_from_staircase``, ``irq_clear_with_chain_break``,
       ``chain_breaks_counted``, ``drop_egress_counted``
     - Registers, monitor
     - The staircase clamp, commits into and out of the mode, interrupt bit
       5 and counters 22 and 23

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

Formal proofs
-------------

The proofs run with SymbiYosys on Yosys's SystemVerilog reader. Each job is a
harness in ``dv/formal`` that wraps one unit, drives its inputs within the
limits that its neighbours keep, and follows the frames with a model. The
scheduler and encoder framing harnesses take their model from the same module
as their bound checkers (``dv/checkers/mgw_sched_track.sv`` and
``dv/checkers/mgw_enc_track.sv``), so the proof and the tests follow the
frames alike. The properties are immediate assertions, and each one is also a
concurrent assertion in a bound checker, so it runs in every top-level test as
well.

You run every job with ``make formal``, or one with ``make formal-<job>``. A
job passes only when SymbiYosys ends with ``DONE (PASS``, and a failed or
undecided job stops the target.

.. list-table::
   :header-rows: 1
   :widths: 14 46 22 18

   * - Job
     - Properties
     - Mode
     - Checker
   * - ``fbuf_skew``
     - Every stripe address of each bank column, with the column's own
       address skew, and the lane ends' rotation of the read and the
       write-back place and return each tile once and in codeword order.
       The same holds for a staircase pair stripe (16 distinct banks of two
       groups) and a block tile row (the 8 banks of one half), through the
       address, half-swap and rotator modules.
     - Induction, depth 2
     - ``mgw_fbuf_chk``
   * - ``alloc_order``
     - Frame sets are handed out in ring order, a held set is never offered,
       and the busy flags follow decode start and egress drain.
     - Unbounded (PDR)
     - ``mgw_fbuf_chk``
   * - ``eg_queue``
     - Egress launches only the oldest waiting frame, with its own set, never
       before its launch time and never while the previous frame is leaving.
       A frame that is due is launched in that cycle when egress is free. The
       read of stripe 0 comes no earlier than two cycles before the launch
       time and only after the previous frame's last stripe was read. Each
       status follows its record through the FIFO, and the last beat of each
       frame carries the sequence number of the frame launched, so no frame
       is lost or sent twice. At most four frames wait.
     - Induction, depth 4
     - ``mgw_eg_queue_chk``
   * - ``sched``
     - In both modes, a completed fill starts or is dropped within 32 cycles,
       only at a slot start and with its own set. A six-iteration frame
       starts or is dropped only in the two slots after ``t0 + 227``. The
       read request of each stripe comes two cycles ahead of its RAM read.
       A channel holds one frame at a time, for exactly 256 or 384 cycles by
       the mode, and reports its record two cycles ahead of its decode end
       and its status at the decode end, once, in frame order, with a due
       flag that matches the launch target of its mode. No decode write-back
       lands in a set that egress is reading. In the staircase sequencer
       (``mgw_sched_stair`` with free ingress inputs under the
       specification's spacing rules), slots decode the pairs ``k - 4``,
       ``k - 2``, ``k`` and ``k - 5`` in that order, pairs of any three
       consecutive slots share no block, every slot of a chain or its flush
       plans on the records of its pair's blocks, and no write to a block is
       requested once its copy is less than 16 cycles away, so every
       write-back lands before the copy.
     - Induction, depth 2
     - ``mgw_sched_chan_chk``, ``mgw_sched_chk``, ``mgw_set_use_chk``
   * - ``enc_col``
     - A column of the encoder leaves its information rows unchanged, then
       rows 239 to 254 equal the remainder of the column times x^16 divided
       by the generator (formed in the harness from the minimal polynomials
       of a and a^3), and row 255 is the parity of all rows before it.
     - Induction, depth 2
     - ``mgw_enc_frame_chk``
   * - ``enc_frame``
     - Every frame that starts leaves as exactly 128 beats, with the start
       flag on beat 0 and the last flag on beat 127 only. Each information row
       that the framing rules keep leaves once, in order and in its own beat,
       and the rows that a cut frame lacks leave as zero rows. Input ready is
       low only while a beat is held, while zero or parity rows are sent, or
       in the cycle after reset. At most three frames are in flight.
     - Induction, depth 3
     - ``mgw_enc_frame_chk``
   * - ``enc_stair``
     - The staircase encoder's block store sees at most one access a bank
       a cycle, a finished tile row is written before its rows can change
       and after at most one cycle of waiting, and the column that the store
       holds or keeps is the one the next beat needs.
     - Induction, depth 8
     - ``mgw_enc_stair_chk``
   * - ``dm_gearbox``
     - Both gearboxes of the demapper pass every item once and in order, with
       the real buffer sizes, group starts, flushes and backpressure, at a
       group of 4 beats and 6 words.
     - Unbounded (PDR)
     - The harness alone

The egress harness drives product frames only and reads an idle model of
the staircase side of egress (``dv/formal/mgw_eg_stair_idle.sv``) in place of
``mgw_eg_stair``, because the decoder never holds frames and staircase blocks
together. The staircase egress is checked by its unit bench and bound
checker, not by a proof.

Sizes are reduced where this does not change the property. The scheduler runs
with 4 lanes (``LANES=4``) and free lane results, so the early stop can take
any path. The egress harness cuts the stripe data (the crossing register, both
stripe buffers and the row flags), whose values reach only the output data and
the uncorrectable bit. The column proof follows column 0 of the 256, which are
all alike.

The egress, scheduler and encoder proofs close by induction with extra
assertions that tie the unit's internal registers to the harness model (the
queue entries, status FIFO, launch targets and due flags, the slot counter,
pending record, channel state and request pipeline, the column remainder, and
the encoder's hold, fill and pipeline stages). A rewrite of those units must
update these assertions. The scheduler's frame mode and stamp are free inputs,
so one job covers both modes and every stamp with the full 12-bit time
arithmetic. Its inputs are limited only to what ingress, the register file
and egress guarantee, which for the six-iteration mode is a fill by
``t0 + 227``, a record that is stable in the cycle before the fill, and one
mode for all frames waiting or decoding (``a_fill_by_start``,
``a_record_stable`` and ``a_one_mode`` in ``mgw_sched_chk``).

The scheduler proof takes from seconds to 40 minutes depending on the load of
the machine, the egress proof 2 to 6 minutes, the encoder framing proof about a
minute, and the other jobs seconds.

Bound checkers
~~~~~~~~~~~~~~

Checkers in ``dv/checkers`` are bound into the RTL in every simulation of the
top-level, system and unit testbenches that hold their unit.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Checker
     - Bound to
     - Checks
   * - ``mgw_fbuf_chk``
     - ``mgw_fbuf``
     - One user of each store a cycle, the RAM enables of every set and bank
       column against the requests two cycles earlier, no request in the
       first cycle after ``rst_n`` rises (``a_idle_after_reset``), the
       write-back's stripe equal to that of the early tag a cycle before
       (``a_early_stripe``), engine and egress read data in their cycle, each
       lane's copy of the lane controls, the lane-order and bank-order maps,
       and the allocator's ring
   * - ``mgw_set_use_chk``
     - ``mgw_top``
     - No frame-store RAM of a frame's set enabled in a half that the frame
       skips (``a_no_access_skipped``), every channel bank read in a half that
       runs, the status halves equal to those predicted from the lane
       results, no decode write-back into a set that egress reads or after
       the decode end, and no launch or stripe-0 read of a set whose decode
       has not ended
   * - ``mgw_sched_chk``, ``mgw_sched_chan_chk``
     - ``mgw_sched``
     - Reads at their slot and in order with the frame's fields, the lane
       flags one cycle ahead of the results and named with their own stripe,
       start or drop within the wait bound at a slot start, one frame a
       channel, the record and status of each frame, and the limits of the
       proof's inputs. Both run on one instance of the tracking model.
   * - ``mgw_sched_record_chk``
     - ``mgw_sched_stair``
     - Every plan, finish write, chain-end mark, copy command and copy status
       on the record its block holds, a completed block's record free of any
       block whose copy status is still to come, and no slot of the last
       chain still to return when a chain's first block completes
   * - ``mgw_lane_chk``
     - ``mgw_lane``
     - Input and output latency, the early flags 9 cycles after the input
       and equal to the outputs a cycle later, successes that are codewords,
       a failure that keeps its input, the changed report and the veto window
   * - ``mgw_ingress_chk``
     - ``mgw_ingress``
     - Stripe writes 8 beats apart, writes of an aborted frame only into its
       own set, the fill completion a cycle ahead of the last stripe's RAM
       write with every stripe written, besides the framing, fill and mode
       rules
   * - ``mgw_eg_queue_chk``, ``mgw_egress_chk``
     - ``mgw_egress``
     - Launch order, set and time, the read of stripe 0 ahead of the launch,
       queue and FIFO room, the sequence number and status on every last
       beat, the hold of a beat under backpressure and the first-beat latency
   * - ``mgw_enc_frame_chk``
     - ``mgw_enc``
     - 128 beats a frame with the start and last flags on beats 0 and 127,
       every kept information row once and in order, zero rows after a cut,
       and every column a codeword with even parity
   * - ``mgw_dm_in_chk``
     - ``mgw_dm_in``
     - The input slice's ready and its two registers, the group,
       resynchronisation and discard rules, the gearbox's fill bounds, and
       its advance equal to the advance predicted at the edge before
       (``a_advance_follows``)

The checkers of the scheduler, frame sets, encoder framing, register file,
monitor, ingress, lane, decoder, encoder and egress start an assertion only
at an edge that samples their reset high, besides disabling it while the
reset is low. The disable sees the reset level after the edge, so at the one
edge that samples a one-cycle pulse low it would let an attempt start from
the state before the reset and fail when the reset clears that state.

Planted faults
--------------

The table ``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row
names one line of the RTL, the fault planted there and the tests that must
fail on it, or ``eqy TOP PARAMS`` when the fault is proved equivalent to the
original module. A row can also name a line of the testbench, to show that a
figure of a checker is pinned (row m392 pins the system checker's slot phase).
You run them with ``make mutants``, which plants each fault in a copy under
the build folder, builds it, and runs the row's tests in turn until one fails.
A row is killed when a test fails while its testbench still compiles. A
test that reaches its wall-clock limit, or whose simulator is ended by a
signal (such as the kernel's when memory runs out), kills no row. The target
fails on any survivor, time-out, run ended by a signal or row that does not
build. Only rows
of units listed in ``dv/mutants/units.txt`` run, and
``MUTANTS_ARGS="--ids m40,m41"`` runs a few rows.

A fault that changes only the reset value of a register loaded before it is
read cannot be caught by a test, and eqy, which steps once from a free
register state, cannot prove it either. Such a row reads ``seq TOP
[PARAMS]``: synthesis builds a miter of the original and the faulted module
with every register starting at zero and ``rst_n`` free, and ABC's
sequential prover (``dprove``) must find the two equal in every reachable
state. Row m451 (the reset value of the staircase sequencer's chain
position) is proved this way. The route fails as it should on the
scheduler rows m445 and m447, which the tests kill.

A row whose test reads ``waived: REASON`` is not run, and the target fails
when more than two rows are waived. The two waived rows (m375 and m386)
change the demapper's input gearbox only in states it never reaches. eqy's
proof, which steps once from a free register state, cannot show that, and a
comparison of the two gearboxes at the size of the gearbox proof, run outside
the flow, found them equal.

The last full run (``.ci/run`` at commit 37d95d3) ran all 215 rows: 205 were
killed (114 by top-level tests alone), 8 are proved equivalent and 2 are
waived. None survived, timed out, was stopped by a signal or failed to build.

Rows are only ever added, and a row leaves the table only when it no longer
builds or its line is gone. After an RTL edit, ``make mutants-reline`` points
each row at the line that now holds its text (the nearest copy when the text
stands more than once) and reports the rows whose line is gone, which then
leave the table (``reline --drop-gone``). Every row is committed before it is
first run.

Rows are drawn or aimed. ``make mutants-draw`` draws rows for one unit from a
fixed random source with the next free ids, never a row already in the
table, and ``DRAW_ARGS="--since COMMIT"`` draws only from the lines changed
since a commit. ``make mutants-aim AIM_ARGS="--at FILE:LINE --operator NAME
--unit UNIT --test TESTS"`` adds a row on a line where an engineer is likely
to go wrong, after checking that it builds. Both take the fault from one
fixed list of operators, which holds, among others, shift direction, ``>``
to ``>=``, ``+`` to ``-`` and back, dropped negations and a crossed port
connection for the wiring of ``mgw_top.v``.

A fault that eqy proves equivalent is proved at the module's ports and
register outputs only, because matching every named net of a wide tree made
a partition of each. A module without registers is proved at its ports
alone.

The staircase mode added rows m444 to m469, drawn with ``--since`` on the
lines the mode added or changed in the scheduler, ingress, egress, register
file and encoder, and committed before their first run. More than half are in control
logic, and 9 of the 25 that stay are named with top-level tests only (m464
was renamed to the register tests that kill it). Row m469 changed the
reset value of the encoder store's pending write address, which is read
only with its pending flag. That register now has no reset, so its line is
gone and the row left the table.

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
     - The bank skew, the direction and amount of the rotators, the
       transpose and the set decode and enables in the bank columns, the RAM
       write enable, the allocator's abort set and ring step, and in egress
       the stripe buffer a beat reads, the launch condition, the hold of a
       beat under backpressure, the row check and its accumulation, the
       uncorrectable flag, the sequence and halves fields of a queued frame,
       the queue head and the due flag of a frame that falls due as it is
       pushed.
   * - Control and wiring
     - In the scheduler the slot phase, the drop at decode start, the
       iteration count, the weight and threshold index, the veto window,
       early stop, the half count and the early due flag. In ingress the
       drop at start of frame, the framing error count, and the scaler's
       rounding and saturation. The monitor's per-iteration routing,
       snapshot and saturation, the register file's commit, interrupt mask
       and counter read decode, the encoder's end of information, and
       crossed connections in ``mgw_top.v`` (the two drop events, the
       uncorrectable interrupt source, the frame-out count, the lane success
       flags and the encoder's output ready).
   * - Six-iteration mode
     - The clamp against the mode bit, the routing of counters 18 to 21, the
       early-stop weight checks of w_5 and w_6, the weight, threshold and
       veto index of the tag, the channel hold, the due flag by mode and the
       gating of the ingress events.
   * - Demapper and receive top
     - In the symbol unit the sign of a term, the label split of the shared
       minima, the minimum on a tie, the hard build's tie rule at the first
       and last stage, the rounding increment and the saturation test. In
       the input the input register, the flywheel and resynchronisation
       conditions, the group position, the restart of the word index at a
       resynchronisation and the gearbox's word load. In the output the take
       of a word at a flush, the advance, the start-of-frame flag, the frame
       count at a flush, the emit of a beat and the saturated LLRs of the
       short word. In the register file the commit request, when a commit is
       applied, the table-valid flag, the table ready to the input, the
       system commit strobe and the squares behind the energies. Also the
       stage at which a slice copies the table, the slice's clock enable,
       and in ``mgw_rx.v`` the decoder's commit input and the shared
       interrupt.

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
``make synth`` or ``make synth-hard`` (or the one that ``GATE_NETLIST``
names) and simulate it with the platform's RVT cell models, without delays,
and the macro model. Each runs four tests.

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
* The six-iteration smoke test (``mode6_smoke``) and the staircase smoke
  test (``sc_smoke``) on the netlist, in the same way.

Both builds pass all four on the netlists of the table in ``synthesis.rst``
(``make gate`` and ``make gate-hard`` at commit d23a794): the control outputs
are known from the first edge, ``smoke`` and ``hard_smoke`` give a latency of
441 cycles, ``mode6_smoke`` 649 and ``sc_smoke`` 348.

``make equiv-<block>`` synthesizes one block and proves that netlist equal to
its RTL. ``make equiv-routed-<block>`` proves the routed netlist of a layout
(``layout.rst``) against the RTL of the commit it was laid out from. The RAM
macros are compared at their pins, and an x of the RTL may take any value.
Only a proof passes. A netlist that is not equivalent, no answer, a refused
input and a failed run are all failures. ``make equiv-results`` lists every
result. The check fails as it should on a planted fault (one NAND2 of the
``mgw_regs`` netlist changed to an AND2 was reported on ``prdata[0]``).

Every routed netlist whose figures ``layout.rst`` gives is proved equal to the
RTL of its commit within ``make pnr`` (``make pnr-<block>`` proves its own,
and ``make equiv-routed-<block>`` proves one again). The proof counts the
cells of the routed netlist as the layout table does, and the RAM macros as
well (for example 20,650 in ``mgw_fbuf_col`` with its 24 macros).

The register file of the demapper was proved only once its energy selection
and sums sat in a module of their own (``mgw_dm_energy``) and its squares were
registered as a commit is applied. With the squares inside each energy
register's cone, two runs gave no answer on the energy registers.

Known issues
------------

Each item is a check that is not met or not run, or a weakness found while
testing, with its reason.

Misses
~~~~~~

* The latency of the six-iteration mode is 649 cycles for every frame
  (``make top TEST=mode6_latency SEED=1202``), against the requirements'
  bound of 448 cycles. No schedule on these lanes can meet it, because a fill
  of 128 beats and twelve half-iterations of 32 cycles alone take 512
  cycles. The bound and the 441-cycle figure hold in the four-iteration mode.
* The soft frame store as a whole and the full-size top level of either build
  are not laid out. The frame store is laid out as one bank column and one
  lane end of each build, whose copies meet only through registered
  crossings. Every block of ``layout.rst`` passes in the run of plain
  ``make synth`` and then plain ``make pnr`` on a clean clone of commit
  ad435bb, and in the earlier run at commit d23a794.

Testbench and checkers
~~~~~~~~~~~~~~~~~~~~~~

* The demapper bench and the system checker time every LLR beat by the
  specification's rule only while the sink has been ready since the demapper
  last emptied. After backpressure they restart the rule at the next symbol
  beat that follows an idle cycle, and check the data and order alone until
  then.
* No system test cuts a frame exactly at its first or last LLR beat, and the
  start of frame that meets the cycle in which a launch frees its set is
  driven by ``set_free_edges`` on the decoder bench only, not through
  ``mgw_rx``.
* A fault that made the demapper window also decode ``paddr[11]`` is not
  caught, because offsets 0x800 to 0xFFF are unmapped in both windows.
* The decoder bench's rule for a set freed by a drop at decode start or by
  an abort, in the cycle of that drop or abort, is not driven by a test,
  because no start of frame can reach the set then. The count of FRAMES_IN
  for a frame whose fill completes near the edge that samples ``rst_n`` low
  is not driven by a test either.
* ``mode6_presetn`` fails, rather than predicts the counters, when a fill,
  an output frame or a mode drop falls while ``presetn`` is low. Its listed
  seed avoids that case.
* The scheduler's due flag of a finished frame is 1 only where a frame
  reaches egress in the cycle it falls due, which ``launch_deadline`` and a
  few six-iteration tests reach. Its planted-fault rows m430 and m431 are
  killed by ``launch_deadline`` alone.
* The frame-store unit bench sees the stores through the ports only, so the
  address each bank column uses is checked by ``mgw_fbuf_chk`` and the
  bank-skew proof, not by the bench. Reads requested before a reset may still
  leave the frame store after it, and the specification says nothing of them.
* The ingress unit bench runs in the hard build only when you pass
  ``-G HARD=1`` to the simulator, because ``make test`` runs unit benches in
  the soft build.
* The built frames of ``mode6_iters`` and ``mode6_writes`` all use the scale
  0x10, except where the SCALE register is the change under test.
* A frame that uses the whole idle allowance and then waits a full channel
  period leaves no spare cycle between its last write-back and egress's
  first read, so the 441-cycle latency has no margin in that case. Only
  ``launch_deadline`` reaches it. ``store_late_decode`` makes decodes reach
  egress as they fall due, but only once or twice a run, and there is no
  cover point for that case.
* The encoder's input-ready rule is checked cycle by cycle only while the
  output is ready. Under backpressure the tests check the hold rule and the
  data, and the specification gives no timing for the zero rows of a cut
  frame.
* The counter-saturated interrupt and the saturation of the 48-bit counters
  are not tested at the top level, because reaching 2^48 events takes far too
  long in simulation. ``tb_regs`` tests them by placing counter values
  directly into the monitor.
* The fault operators cannot swap two indices or reorder the allocator's
  abort and start, so those mistakes have no planted-fault row. The two
  scheduler registers added for timing (``slot_edge_reg``,
  ``next_chan_reg``) have no row of their own.
* The text of planted-fault row m09 stands more than once in
  ``mgw_ingress.v``, so ``make mutants-reline`` follows it to the nearest
  copy, which was checked by its surrounding lines. The reline also follows
  a row to a single copy of its text elsewhere in the file when its own line
  changed, so every edit of a unit with rows needs its moved rows read (m11
  was restated on its changed line in this way). The draw does not reach
  ``wire`` declarations with a value, ``end else if`` lines or port
  connections, so the frame store's set hits, the scheduler's due look-ahead
  and the top's wiring have aimed rows instead (m411 to m420, m430 to m440).
* The demapper input gearbox finds the room of each outcome of the beat and
  of ``advance_next`` with its own copies of the take rule and the count
  left, and selects one. Its old and new forms were proved equal once, but
  no checker or proof ties ``room_one_next`` and ``room_two_next`` to
  ``left_next`` now, and the gearbox proof connects ``room_one_next`` only.
  Faults planted by hand in copies of the file (the key-word hold left out
  of the beat outcome's take, and ``<`` for ``<=`` in the beat outcome's
  compares of either room) passed ``dm_full_rate``, ``dm_backpressure``,
  ``dm_line_rate`` and ``dm_line_rate_gaps``. Whether the states that tell
  them apart are reachable was not settled. A ready that rises one cycle
  late when the buffer empties with no beat (``left_idle`` taken as
  ``fill_idle``) also passes every demapper test, because the specification
  bounds ``s_axis_sym_tready`` from above only and the throughput tests
  still meet their figures. With ``advance_next`` unknown, the room is
  unknown in simulation, where the earlier form gave 1.
* The saturation count's move into the demapper output stage was proved
  equal to the old output stage with the old count in the hard build. One
  proof of the soft build gave no answer in 28 minutes. The routed output
  stage of each build is proved equal to its own RTL.
* Bound checkers that start an attempt on the edge that samples ``rst_n``
  low must sample ``rst_n`` themselves, because a one-cycle pulse is
  released on that edge and ``disable iff`` does not see it. The checkers
  were searched for properties with ``|=>`` or ``$past`` and those found
  were mended, but a property written another way could still raise a
  false alarm at such an edge.
* The harnesses of ``eg_queue``, ``sched``, ``enc_col`` and ``enc_frame`` name
  internal registers of their units for the induction, so a rewrite of those
  units must update them. The gearbox proof runs at a group of 4 beats and 6
  words and assumes at most two groups upstream of the output gearbox, so the
  demapper's constant frame latency is shown by simulation only.

* The staircase model and the Python decoder it is checked against were
  written from one reading of the specification, so a misreading shared by
  both would pass ``make model-check``. The top-level tests compare the RTL
  with that model, and the unit benches of the scheduler, ingress, egress and
  frame store each compute their expectations from the specification on
  their own.
* The system checker of ``mgw_rx`` does not model a resynchronisation, an
  output stall or an egress drop in the staircase framing, and the
  ``rx_sc_*`` tests do not drive them. A block that reaches a decoder in a
  product mode is modelled as aborted, but no test reaches that path.
  ``rx_sc_commits`` decodes at an Es/N0 of 15 dB with random tables, so most
  of its blocks are uncorrectable: it shows exactness against the models, not
  recovery of the information.
* No test writes ENC_CTRL twice with no frame between, or changes the
  encoder's mode with a start of frame that cuts a frame in progress.
* The staircase egress makes a block due at once when it is kept after its
  launch time, so a late copy cannot hang egress. The specification's
  schedule never keeps a block that late, so no test reaches this path and a
  fault planted in it survives.
* The demapper's staircase framing takes its mode at a group start and
  relies on frames 1 and 2 of a group starting long after its first beat.
  This is shown by simulation (``rx_sc_*``), not by a proof.
* The staircase scheduler's first-decode flags and its result path (failed
  codewords and corrected counts) are checked by the unit bench, the
  checkers and the top-level tests, but not by ``formal-sched``.

* ``make coverage`` may fail to build the frame-store unit bench
  (``build-unit-fbuf``) on a machine of 24 GB. Verilator's translation of the
  bench, which holds the whole frame store of both builds and its staircase
  parts, grows past 18 GB, and it was killed in two earlier full runs while
  other builds ran beside it. In the runs at commits 3636233, e5eec21 and
  37d95d3 it built in 3,894 s, 3,080 s and 3,121 s, and ``unit-fbuf``
  passed. Both runs stay listed in ``dv/tests/known_failures.txt``. The bench itself passes in ``make test``,
  and the line and branch figures of ``rtl/`` were 96.3% and 99.7% both with
  it (3636233) and without it (6ef6702).

Design and flow
~~~~~~~~~~~~~~~

* ``.ci/run`` took 68 minutes (4,068 s) on a clean clone with eight cores
  at commit 37d95d3, 309 passed and 0 failed, against the aim of about 30.
  The coverage step sets that time, because the frame-store bench's build
  (``build-unit-fbuf``) translates for about 10 minutes and then compiles its
  C++ with the one or two jobs that free memory allows, for 24 to 45
  minutes (one job in that run). At commit f600c68, with the wait for free
  memory but without the bench's reservation, the run took 51 minutes
  (3,085 s, 309 passed). An earlier run at commit 913231c took 154 minutes,
  for reasons that were not found.
* One earlier CI run failed because ``rx_mode6_rate`` (seed 985, soft
  build) reached its wall-clock limit of 900 s with nothing wrong in its
  log. The run takes about 20 s alone and gave the same log in 28 runs here,
  eight at a time and at 1, 2, 3 and 8 simulator threads, so the cause was
  not proved. In the run at commit f600c68 the free memory fell to 168 MB
  while the frame-store bench translated in 17.9 GB beside the simulations,
  which slows every job by paging. Every job of a run now waits for free
  memory, and that bench reserves 19 GB for its translation and 12 GB for
  its compile. In the runs at commits e5eec21 and 37d95d3 the free memory stayed
  above 1.2 GB and 2.5 GB. The check does not count jobs that started in the last poll and
  have not grown yet, so several jobs can still start into the same room,
  and the planted faults' equivalence proofs do not wait.
* The sequential proof of row m451 depends on how the staircase
  sequencer's record index is written. With the next record held in a
  counter of its own, which gives the same index, the prover did not decide
  the row in 20 minutes. The RTL takes a chain's first record from the last
  one and the others through the chain's offset, and the row is proved
  within the full run above. A later edit of that logic may need
  another proof method for the row.

* Each bank column and each lane end registers its own copy of ``rst_n``,
  so the frame store takes no request in the first cycle after ``rst_n``
  rises. A lane end also enters reset a cycle late, so a read under way may
  still load its data registers, which the store no longer marks valid. No unit makes
  one then, because every request follows a filled frame, and
  ``mgw_fbuf_chk`` asserts it (``a_idle_after_reset``). A unit that could
  request at once after reset would lose its request. A request made in the
  first cycle of a reset never reaches a RAM.
* The staircase encoder (``mgw_enc_stair.v``) keeps its own copy of the
  input framing, hold and zero-fill logic of the product encoder
  (``mgw_enc_prod.v``), with 32 beats in place of 120. One framing module
  shared by both would remove about 40 lines that must now change together.
* The forced-failure slot of a chain of one block reads the channel store of
  the missing next block, which after ``rst_n`` was never written. The lanes
  then report an unknown changed flag, total counts and high-half decisions
  in simulation (stale values in silicon). The high half is not written
  (``WE_HI`` is 0) and the scheduler takes only the success flags and the
  low-half counts of that slot, so no output depends on them.
* The ingress's count of held frames and blocks for the mode rule is 5 bits
  wide. The most blocks the decoder can hold at once (about 20: 11 between
  start and copy, 8 in the egress store and one being sent) is reasoned, not
  proved.
* Hold slack is thin in some blocks after layout, because every input port
  has a minimum delay of 0. At the fast corner the lane end has +2.6 ps
  (+1.4 ps in the hard build) and ``mgw_sabm_hard`` +1.6 ps.
* The scheduler presents ``rd_req_valid`` and ``rd_req_tag`` from its start
  decision and stop flag in the edge cycle, not from a register of their own,
  as ``rd_next`` did before, and they go straight to the 16 bank columns'
  copy registers. Registering them would move the start decision to three
  cycles before the slot start, which needs the fill completion and the
  egress drain a further cycle ahead. The scheduler's layout meets with
  +93.7 ps, but the wire to the bank columns is timed only in a layout of the
  whole store.
* The block layouts of the bank column and the lane end do not time the
  central tag pipeline or the crossing wires between them. Only the hard
  build's whole store is laid out with them.
* ``presetn`` reaches the demapper input gearbox's take and ready logic
  through the table-ready flag in the same cycle. The demapper's symbol
  inputs reach their registers through about two cells, so their hold rests
  on the layout's 10 ps repair margin.
* The fast-corner cell library has an unconditional A-to-Y arc on the XOR2
  and XNOR2 cells that the slow-corner library lacks, and every layout step
  skips it with a warning. The conditional arcs of those cells are still
  timed.
* The platform characterizes the RAM macro at the typical corner only, so
  both layout corners and synthesis use the same macro timing.
* The synthesis estimate stays near zero slack on every deep path, because
  synthesis spends spare slack on area, so the run at 95% of the period is
  the one that shows margin (``synthesis.rst``). Timed as a kept module, the
  soft lane shows ``out_ok_reg`` to ``out_st`` at about -37 ps, against an
  output time that synthesis derives for the lane's ports. The flat netlists
  do not show the path, and the routed lane and 4-lane engine have met setup
  on it, so it was not pipelined.
* The gate-level runs have no delays and cover one frame per build and mode
  (one group per build for the demapper), so hold and setup at the macro
  pins and the timing of the clock-gate latches are left to static timing.
  None of them drives the encoder's input, so the encoder in the full-size
  netlists runs at gate level only from reset. The encoder's own routed
  netlist is proved equal to its RTL (``make equiv-routed-mgw_enc``).
  Synthesis lint warns that the clock-gated stage registers of the lane, the
  frame store and the demapper's slices (``advance_reg`` in
  ``mgw_dm_out.v``) are enabled by registers of the same edge.
* The demapper's applied table and energies have no reset, because
  ``presetn`` must not change them for a group in flight. They are unknown
  until the first commit, and the table-valid flag discards every group
  before it.
* With the default weights the early stop rarely fires near the decoding
  threshold (7.98 to 8 halves on average at 4.3 to 4.55 dB Eb/N0), because a
  stored channel value above the weight flips its bit back in every half.
  This limits the power saving of the early stop, not its correctness.
* The channel generators of the model use the C library's ``log`` and
  ``cos``, so the exact LLRs of a seed may differ on another C library.
