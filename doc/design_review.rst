Design review
=============

The architecture was reviewed before design work by reviewers who worked
concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the cycle and memory budgets.
Each row below is a fault they could show, with the change made and the test
or run that covers it. A second reading of the plan against the requirements
added rows 9 to 13, and working the encoder's interface and framing
through in the same way, as its specification and RTL were written, added
rows 14 to 16. Each later feature was reviewed the same way before its
design work: the 4D demapper (rows 17 to 21), the six-iteration mode (rows
22 to 25), the frame-store networks (rows 26 to 28) and the staircase-code
mode (rows 29 to 34).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Latency timed from fill completion made a frame with idle input
       cycles leave later, and 30 idle cycles gave 454 cycles, over 448.
     - high
     - Egress launches a fixed number of cycles after the accepted start of
       frame, with an allowance of 16 idle cycles inside a frame. A slower
       frame is aborted as a framing error.
     - ``latency_gaps``, ``idle_overrun``
   * - 2
     - Gating lane clocks for a skipped half-iteration froze the other
       frame's stripes, still in the one-slot pipeline, so they were written
       back stale.
     - high
     - Every stripe carries a valid bit from read to write-back, and stage
       enables, clock gates and write enables follow it.
     - ``iter_mix``
   * - 3
     - An early stop changed the soft build's output, because the next half's
       hard input is the sign of the scaled reliability, not the stored
       decision.
     - medium
     - The stop also needs no codeword changed and later weights at least
       the current one, so that the skipped halves provably change nothing.
     - ``early_stop_equiv``, ``early_stop_weight``
   * - 4
     - The shift-and-add reference keeps a window of bit positions, while the
       requirements keep the three most significant one bits (0x13 differs).
     - low
     - The requirements' rule is kept, and the specification notes the
       reference's form.
     - ``reg_reduce``, ``tb_regs``
   * - 5
     - A fill completing on a slot boundary let the engine read a channel
       store in the same cycle as ingress wrote it.
     - medium
     - Decode starts at the first slot strictly after the last write, and the
       wait bound is 32 cycles.
     - ``slot_phase``, frame store checker
   * - 6
     - After a long egress stall at full rate, a frame missed its slot, every
       later frame stayed late, and egress read frames still being decoded.
     - high
     - A frame never starts later than the wait bound and is dropped instead.
       Ingress drops a frame whose set still holds an unlaunched frame.
     - ``sets_full_stall``, ``rx_info_drops``
   * - 7
     - The encoder had no start of frame, so a reset in mid-frame turned the
       old frame's tail into an extra padded frame.
     - medium
     - The encoder input carries a start of frame and discards beats until
       the next one after a reset or framing error.
     - ``enc_reset``, ``unit-enc``
   * - 8
     - A miscorrection in the last column half-iteration left every column
       successful and some rows wrong, and the uncorrectable flag missed it.
     - medium
     - Egress checks the syndromes and parity of all 256 rows.
     - ``last_half_miscorrect``, ``waterfall_awgn``
   * - 9
     - The weight of the scaled reliability was one iteration ahead at every
       iteration boundary (half 2 used ``w_2`` for a result of iteration 1).
     - high
     - Half ``h`` uses ``w_j`` with ``j = floor((h-1)/2) + 1``, and the
       early-stop weight test compares with that weight.
     - ``weight_index``, ``early_stop_weight``, ``tb_lane``
   * - 10
     - A frame dropped at its decode start left a hole in the set ring, so
       egress stepping round the ring could send a later frame first.
     - high
     - Egress takes frames from a queue filled at each frame's decode end,
       which dropped frames never enter.
     - ``drop_order``, ``sets_full_stall``
   * - 11
     - Corrected-bit counts summed over every half-iteration counted one
       channel error up to eight times.
     - medium
     - Only the last half-iteration run is counted.
     - ``corr_counts``
   * - 12
     - After a datapath reset in mid-output, a receiver could not find the
       start of the next frame.
     - medium
     - ``m_axis_info`` carries a start-of-frame flag on beat 0.
     - ``reset_mid_output``
   * - 13
     - It was open whether a start of frame inside a frame is lost or begins
       a new frame.
     - medium
     - The beat aborts the frame in progress and is beat 0 of a new frame,
       in ingress and in the encoder. The encoder completes the cut frame
       with zero rows first and holds the beat meanwhile.
     - ``early_sof``, ``enc_framing``
   * - 14
     - An encoder start of frame that also carries ``tlast`` and cuts a frame
       could count one or two framing errors, and ingress already counts two.
     - low
     - Two errors, counted in the cycle the beat is accepted, as in ingress.
     - ``enc_framing``, ``unit-enc``
   * - 15
     - An encoder input beat accepted in the cycle the output stalls has no
       pipeline stage to go to, so with a ready that only looks at the
       output it is lost or the ready path runs combinationally from
       ``m_axis_enc_tready`` through the block.
     - medium
     - A one-beat hold register takes that beat, and the registered input
       ready stays low until the output moves again. The specification gives
       the exact rule.
     - ``enc_random``, ``enc_framing``, encoder checker
   * - 16
     - A datapath reset while the encoder holds a cutting start of frame
       left it open whether the held beat survives the reset.
     - low
     - The reset abandons the frame, its pipeline and the held beat.
     - ``enc_reset_held``

4D demapper
-----------

The demapper's plan was reviewed in the same way before its design work,
looking for faults in ordinary operation, at limits, errors and mode
changes, and against the budgets. The rows continue the numbering above.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - With no table committed, or after ``presetn``, every magnitude and
       energy is 0, every LLR is 0, and the decoder passes all-zero frames
       as successes while the link carries nothing. ``presetn`` in mid-group
       also swapped the table inside a group.
     - high
     - A table-valid flag, set by an applied commit and cleared by
       ``presetn``. A group that starts with no valid table is discarded and
       counted. The datapath copies the table at each group start.
     - ``dm_no_table``, ``dm_presetn``, ``dm_rst_n``, ``rx_resets``,
       ``rx_presetn_sof``
   * - 18
     - A cap of 25,000 cells a symbol unit could not hold, because the 256
       signed-product selections alone are about 15,000 cells.
     - high
     - The cap is 30,000 cells a unit from a bottom-up count, and the engine
       is about 2.9 million cells. The engine is laid out as a 4-unit slice
       with its table copy, and synthesis times the full fan-out.
     - ``make synth-demap``, ``make pnr-mgw_dm_slice4``
   * - 19
     - A group is 341.3 engine words, so free-running gearboxes put the end
       of one group and the start of the next into one word. At a commit the
       old tail was demapped with the new table, and the latency of frames 1
       and 2 drifted with upstream gaps.
     - medium
     - Both gearboxes restart at every group start, marked or flywheel. The
       latency is measured from the input beat that completes a frame's
       first LLR beat and is constant for each frame position.
     - ``dm_commit_every_group``, ``dm_commit_resync``, ``dm_line_rate_gaps``,
       ``dm_stalled_starts``, ``dm_resync_cut_frame``, ``make formal-dm_gearbox``
   * - 20
     - The demapper's commit lands at a group start and the decoder's at a
       start of frame, so a format change committed to both could decode
       frame 2 with the new decoder settings on LLRs of the old table.
     - medium
     - A system commit applies the table at a group start and then strobes
       the decoder's commit, so the decoder changes at frame 0 of the same
       group.
     - ``rx_sys_commit``, ``dm_system_commit``
   * - 21
     - The energies were computed at the commit write while the shadow was
       applied at the next group start, so a shadow write in between applied
       a new magnitude with old energies.
     - medium
     - The shadow as it stands at the group start is applied and the
       energies are computed from it. A readable bit shows a pending commit,
       and flywheel group starts apply commits too.
     - ``dm_shadow_pending``, ``dm_commit_stopped``, ``rx_commit_every_group``

Six-iteration mode
------------------

The plan of the six-iteration mode was reviewed in the same way before its
specification and RTL were written, with cases of mode changes in flight,
resets and byte writes, and against the latency bound.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - ``presetn`` at cycle 300 in the six-iteration mode returns the
       configuration to the four-iteration reset values. Frame Z (six
       iterations, start of frame 240) launches at 883, and frame X (four
       iterations, start of frame 470) takes slot 624 and is due at 905
       while egress still sends Z, so X leaves late (latency 539) or out of
       order. The plan tied the drain to a commit only.
     - high
     - The datapath keeps a running mode that ``rst_n`` alone sets. A start
       of frame of another mode is dropped (DROP_SOF) while the decoder
       holds any frame, whatever changed the mode, and the first such start
       of frame with the decoder empty runs in the new mode.
     - ``mode6_presetn``, ``mode_change``, ``mode_change_stall``,
       ``mode6_rst_n``, ``unit-ingress``
   * - 23
     - With the mode bit outside CTRL byte 0, clearing it with
       ``pstrb = 0010`` keeps N = 6 and l = 6 unclamped. The first
       four-iteration frame then runs halves 0 to 11 in slots ``s`` to
       ``s + 23`` while the next frame on its channel starts at ``s + 16``,
       so two frames share lanes and read network, and it launches at
       ``t0 + 435`` before its last write.
     - medium
     - The mode bit is CTRL bit 7, in byte 0 beside N and l, and a write
       clamps N and l against the mode bit written with them.
     - ``ctrl_bytes``, ``unit-regs``
   * - 24
     - The plan said that a mode change through ``mgw_rx`` drops the frames
       of one group. The drain lasts until the last old frame has left (769
       cycles after its start of frame in the six-iteration mode with
       egress ready), so five frames over two groups are dropped in the
       reviewer's case, and any number under backpressure.
     - low
     - The specification states the rule: frames are dropped from the group
       start until the decoder is empty, not to a group boundary.
     - ``rx_mode_commit``, ``rx_mode_commit_stall``
   * - 25
     - Every six-iteration frame has a latency of 649 cycles against the
       requirements' bound of 448. A fill of 128 beats and twelve halves of
       32 cycles take at least 512, so no schedule on these lanes can meet
       the bound.
     - low
     - None is possible in this architecture. The 441-cycle figure and the
       bound hold in the four-iteration mode, and the known issues list the
       six-iteration latency against the bound as a miss with this reason.
     - ``mode6_latency`` (649 for every frame)

Frame-store networks
--------------------

The frame store missed layout while the muxes of its rotation and transpose
sat on wires that cross the die. Its rework orients each tile in its bank
column, crosses on fixed wiring and rotates at the user end. The rework was
worked through in the same way before its RTL was written, with row and
column stripes, the write-back, ingress and egress stripes, the
six-iteration mode and ``rst_n`` in mid-traffic.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - A frame stops early after half 1. The flags of stripe 15 leave the
       lane's output register in cycle ``B + 61``, and the first read of
       half 2 is in ``B + 64``. With every request copied into the bank
       columns a cycle ahead, the scheduler would have to decide the skip
       from the output registers of 16 lanes, through the stop test, into
       its request register in one cycle across the die. Registering the
       flags first would read stripe 0 of the skipped half.
     - medium
     - Each lane gives every stripe's success and changed flags one stage
       ahead of its output register (``MGW_LANE_FLAG_LAT``, 9 cycles), and
       the scheduler registers them and decides the stop before the next
       half's first request. The specification fixes the stage.
     - ``stop_every_half``, ``mode6_stop_every_half``, and
       ``a_no_access_skipped`` in ``mgw_set_use_chk`` (no frame-store RAM
       of the set enabled in a skipped half)
   * - 27
     - The ingress write rotated the staged rows with no register before they
       crossed the die, and the egress read crossed the die and rotated
       before its first register. Each was a 16-to-1 rotation and a die
       crossing in one cycle (16,384 and 4,096 bits), the combination that
       failed layout.
     - medium
     - Ingress rotates each row into bank order as it enters staging. Egress
       registers the rows at its end before it rotates them and requests a
       frame's first stripe a cycle earlier, so the latency stays at 441
       cycles. The specification gives the egress pipeline.
     - ``target_latency``, ``mode6_latency``, and the layouts of the bank
       column, lane end, ingress and egress
   * - 28
     - A stripe whose tiles need different rotation amounts cannot take one
       amount for all its words. In a staircase block row, tile 5 sits in
       bank 0 and needs amount 11, so a plain rotation by 3 puts the tile of
       bank 8, from another block, into word 5. An ingress write of such a
       row fails in the same way.
     - low
     - The last level of the rotator (level 8) takes one select bit per
       word. The product modes set every bit from the stripe.
     - The rotator cases of ``make unit-fbuf`` (both directions, level-8
       bits equal, random, and set or clear in one word alone), the
       staircase parts of ``make unit-fbuf`` and ``make unit-ingress``
       (every tile row of both halves and slots), ``formal-fbuf_skew``
   * - 29
     - The encoder is fed blocks 0 to 9 with ``tlast`` on beat 10 of block
       5. Restarting the chain from a zero block after the framing error
       encodes ``B_6`` against zeros instead of the completed ``B_5``, so
       the decoder, seeing ten well-framed blocks in one chain, fails every
       codeword of pair 6, and the hard build miscorrects about a quarter
       of them.
     - high
     - A cut block is completed with zero information rows and stays in the
       chain. The encoder restarts from a zero block only after ``rst_n``
       or a mode change.
     - ``enc_sc_cut`` (every row of ``[B_{j-1}^T | B_j]`` a codeword across
       early ``tlast``, a start of frame inside a block and a missing
       ``tlast``), ``enc_sc_decode`` (encoder to decoder across a cut,
       output exact)
   * - 30
     - After ``rst_n``, block 0 and then an aborted block 1: pair 0 is
       skipped at the chain start and pair 1 has no ``B_1``, so nothing
       writes the state of ``B_0`` and its copy sends stale decisions with
       no flag.
     - high
     - A block that no decode writes gets a forced-failure write of its
       half (``h`` the channel sign, ``f = 0``) in the slot of its next
       pair's first decode, and its status reports no decode and the
       uncorrectable flag.
     - ``sc_single_block`` (chains of one block ended by an abort and by a
       timeout, both builds), the forced-slot checks of the lane and
       scheduler checkers
   * - 31
     - The largest idle allowance that meets 448 cycles (``G_S = 19``)
       leaves about 58 cycles of egress stall tolerance. Egress sends at the
       input's own rate when blocks come back to back, so a stall is never
       made up, and two stalls of 100 cycles far apart drop two blocks.
     - medium
     - ``G_S = 8``, set from the stall budget, and ``LAT_S = 348`` from the
       real path. The specification states the cumulative tolerance (155
       cycles with blocks back to back) and that a backlog drains only
       through input gaps.
     - ``sc_egress_stall`` (stalls within the tolerance with recovery, and
       past it with drops counted and order kept, both builds)
   * - 32
     - A three-error row in pair ``j + 1``'s last decode (two errors in
       column ``r`` of ``B_j``, one in ``B_{j+1}``) miscorrects two other
       bits of ``B_j`` and reports success. Every decode of pairs ``j`` and
       ``j + 1`` succeeded, so ``B_j`` leaves with four wrong bits and no
       flag.
     - medium
     - The egress copies check every row codeword of pair ``j`` by
       accumulating syndromes and parity over the copies of ``B_{j-1}``
       and ``B_j``, and a failure sets the uncorrectable flag.
     - ``sc_row_check`` (soft build: three strong errors in a row of
       ``B_{j+1}`` that complete, with two bits of ``B_j``'s column and a
       weak parity bit, to a codeword of weight 6, so that pair ``j + 1``'s
       only decode miscorrects ``B_j`` and succeeds, and only the row check
       flags it), random chains near the threshold in every ``sc_*`` test
       against the model's flag, and the model check against galois
   * - 33
     - Encoder: beat 31 of ``B_4`` in cycle ``c`` and beat 0 of ``B_5`` in
       ``c + 1``. Rows 0 to 3 of ``B_5`` need columns 0 to 3 of ``B_4``
       including its rows 124 to 127, which reach the encoder store too late
       for a 3-cycle latency, so the encoder would stall about 4 cycles a
       block (242.6 Gb/s against 250.7).
     - low
     - The encoder forwards the last tile row of a block from its registers,
       so the mode keeps the 3-cycle latency.
     - ``enc_sc_throughput`` (back-to-back blocks, ``s_axis_enc_tready``
       never low, 3 cycles for every beat), ``formal-enc_stair``
   * - 34
     - Copying ``B_{k-6}`` during step ``k`` reads it while its last
       write-back (``T_k + 40`` to ``T_k + 47``) is still landing in the
       same state store, so a copy or an assertion built from that reading
       takes decisions before they are final and collides with the
       write-back.
     - low
     - The copy window is stated once, ``[T_{j+6} + 48, T_{j+8} + 32)``,
       and the copy reads tile row ``s`` of ``B_j`` in ``T_{j+6} + 48 + 2s``.
     - ``a_copy_time`` and ``a_copy_final`` in the scheduler checker,
       ``formal-sched`` (no write to a block once its copy is near), and
       the group one-user rule of the frame-store checker
