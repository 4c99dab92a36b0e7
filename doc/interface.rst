Mangawhai-FEC interface specification
=====================================

Mangawhai-FEC decodes a 256 x 256 product code whose rows and columns are
extended BCH(256,239) codewords. The soft build runs the soft-aided bit-marking
decoder with scaled reliabilities (SABM-SR) on 16 component-decoder lanes, for
one to four iterations at one frame every 128 cycles, or in the six-iteration
mode for one to six iterations at one frame every 192 cycles. The hard build
runs iterative bounded-distance decoding (iBDD) on the same lanes and
schedule, in both modes. A third mode decodes a staircase code built from the
same component code, as a chain of 128 x 128 blocks (see
`Staircase-code mode`_).

Frames enter on ``s_axis_llr`` as 128 beats of two array rows, are held in one
of four frame sets, are decoded row by row and column by column in 16-cycle
slots, and leave on ``m_axis_info`` as 120 beats of two 239-bit information
rows. Every frame leaves a fixed number of cycles after its start of frame.
An APB register file holds the decoder configuration, the event counters and
the interrupt.

This document is the reference for the ports, the frame formats, the decoding
algorithm, the timing and the registers. The model in ``dv/model`` and the
testbench in ``dv/tb`` are written from it.

Clocks and resets
-----------------

The block has one clock, ``clk`` (533 MHz target). Both resets are
synchronous and active low.

.. list-table::
   :header-rows: 1

   * - Reset
     - Scope
     - While asserted
   * - ``rst_n``
     - Datapath: ingress, frame store, scheduler, lanes, egress, encoder
     - ``s_axis_llr_tready``, ``m_axis_info_tvalid``, ``s_axis_enc_tready``
       and ``m_axis_enc_tvalid`` are low and every frame in flight is
       discarded. APB accesses and counters keep working. A frame discarded
       by the reset may have added any part of its FAIL_ITER, VETO_ITER,
       CORR_ONES and CORR_ZEROS counts.
   * - ``presetn``
     - Register file and monitor
     - Registers and counters return to their reset values. The datapath
       keeps decoding. A frame that starts while ``presetn`` is low takes the
       reset-value configuration, and frames already accepted keep the
       configuration they carry. Events that happen while ``presetn`` is low
       are not counted.

``s_axis_llr_tready`` is a registered flag. It is low in every cycle in which
``rst_n`` was sampled low at the previous edge, and high from the first cycle
after ``rst_n`` is sampled high. A start of frame presented in that first
cycle is accepted. The stream flags of the other datapath ports follow the
same timing, so "while ``rst_n`` is low" means the cycles after an edge at
which it was sampled low. ``pready`` follows ``presetn`` in the same way, so
an APB transfer started during the reset or in the cycle it ends completes in
the first cycle in which ``pready`` is high.

At the edge at which ``rst_n`` is first sampled low, the flags still show the
state before the reset. An output beat taken at that edge has been delivered,
and a frame whose last beat it is counts in FRAMES_OUT or ENC_FRAMES. An input
beat taken at that edge is discarded without a count and takes no pending
commit.

Ports
-----

The top level is ``mgw_top`` with parameter ``HARD`` (0 for the soft build,
1 for the hard build).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Datapath reset
   * - ``presetn``
     - in
     - 1
     - APB-side reset
   * - ``cfg_commit``
     - in
     - 1
     - Commit strobe, as a write of 1 to COMMIT (tie low when unused)
   * - ``s_axis_llr_tvalid``
     - in
     - 1
     - Input beat valid
   * - ``s_axis_llr_tready``
     - out
     - 1
     - High whenever the datapath is out of reset
   * - ``s_axis_llr_tdata``
     - in
     - 3072 (soft), 512 (hard)
     - 512 six-bit LLRs, or 512 hard bits
   * - ``s_axis_llr_tuser``
     - in
     - 1
     - Start of frame
   * - ``s_axis_llr_tlast``
     - in
     - 1
     - Last beat of a frame (beat 127)
   * - ``m_axis_info_tvalid``
     - out
     - 1
     - Output beat valid
   * - ``m_axis_info_tready``
     - in
     - 1
     - Output backpressure
   * - ``m_axis_info_tdata``
     - out
     - 478
     - Two 239-bit information rows
   * - ``m_axis_info_tuser``
     - out
     - 34
     - Start of frame, upper-row flag and status word
   * - ``m_axis_info_tlast``
     - out
     - 1
     - Last beat of a frame (beat 119)
   * - ``s_axis_enc_tvalid``
     - in
     - 1
     - Encoder input beat valid
   * - ``s_axis_enc_tready``
     - out
     - 1
     - Encoder input ready
   * - ``s_axis_enc_tdata``
     - in
     - 478
     - Two 239-bit information rows
   * - ``s_axis_enc_tuser``
     - in
     - 1
     - Start of frame
   * - ``s_axis_enc_tlast``
     - in
     - 1
     - Last beat of a frame (beat 119)
   * - ``m_axis_enc_tvalid``
     - out
     - 1
     - Encoder output beat valid
   * - ``m_axis_enc_tready``
     - in
     - 1
     - Encoder output backpressure
   * - ``m_axis_enc_tdata``
     - out
     - 512
     - Two 256-bit coded rows
   * - ``m_axis_enc_tuser``
     - out
     - 1
     - Start of frame
   * - ``m_axis_enc_tlast``
     - out
     - 1
     - Last beat of a frame (beat 127)
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - Byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - Write and read data
   * - ``pstrb``
     - in
     - 4
     - Byte strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``
     - out
     - 1
     - High whenever the register file is out of reset
   * - ``pslverr``
     - out
     - 1
     - High for an access to an unmapped address
   * - ``irq``
     - out
     - 1
     - Level interrupt

Every stream follows AXI4-Stream rules: a beat transfers in a cycle where
``tvalid`` and ``tready`` are both high, and once an output's ``tvalid`` is
high its data, user and last bits stay stable until the beat is taken.

Input frame format
------------------

A frame is the whole 256 x 256 array, rows ``r`` and columns ``c`` from 0 to
255, sent row-major as 128 beats. Beat ``k`` carries rows ``2k`` and
``2k+1``. In the soft build, LLR ``i`` of a beat is
``tdata[6i+5:6i]``, at row ``2k + floor(i/256)`` and column ``i mod 256``.
In the hard build, ``tdata[i]`` is the hard bit of the same position.

An LLR is a six-bit two's complement value, positive for bit 0. A hard bit of
1 stands for bit 1.

The first beat of a frame has ``tuser[0]`` high and beat 127 has ``tlast``
high. No other beat of the frame may have either bit set.

The array holds a product codeword of the extended BCH(256,239) code. In
each row and column, position ``j`` below 255 carries the coefficient of
``x^(254-j)`` of a codeword of the narrow-sense BCH(255,239) code over
GF(2^8) with primitive polynomial ``x^8+x^4+x^3+x^2+1``, and position 255 is
an even overall parity bit over the other 255. Positions 0 to 238 are
information. The information of a frame is rows 0 to 238, columns 0 to 238
(57,121 bits).

Framing
~~~~~~~

The idle allowance ``G`` is 16 cycles in the four-iteration mode and 96
cycles in the six-iteration mode, by the mode of the frame (see `Modes`_). If
the start-of-frame beat is accepted in cycle ``t0``, beat 127 must be accepted
no later than cycle ``t0 + 127 + G``.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Start-of-frame beat outside a frame, a frame set free
     - A new frame starts in the set at the fill pointer.
   * - Start-of-frame beat outside a frame, no set free
     - The frame is dropped and counted (DROP_SOF). Its beats are
       discarded.
   * - Start-of-frame beat whose mode is not the running mode, while the
       decoder holds a frame
     - The frame is dropped and counted (DROP_SOF) as in `Modes`_. A frame in
       progress that the beat cuts is aborted as below.
   * - Beat without start of frame outside a frame
     - Discarded without a count.
   * - ``tlast`` on beat 1 to 126, or on the start-of-frame beat
     - Framing error. The frame is aborted and its set is freed. The beat is
       discarded, and so are the beats up to the next start of frame.
   * - No ``tlast`` on beat 127
     - Framing error, handled the same way.
   * - Start of frame on beat 1 to 127
     - Framing error for the frame in progress, which is aborted. The beat is
       beat 0 of a new frame, which reuses the aborted frame's set.
   * - Beat 127 not accepted by cycle ``t0 + 127 + G``
     - Framing error at the end of that cycle. A start-of-frame beat in any
       later cycle starts a new frame. A start of frame in cycle
       ``t0 + 127 + G`` cuts the frame with one framing error and starts a
       new frame.

A set is free for a new frame when the frame it last held has been launched
to egress, dropped or aborted.

Every start-of-frame beat accepted on ``s_axis_llr`` takes the next 16-bit
sequence number, starting from 0 after ``rst_n`` is released, whether its
frame is then decoded, dropped or aborted. The status word of each output
frame carries its sequence number, so that a receiver can tell which input
frames are missing.

Ingress scaling
~~~~~~~~~~~~~~~

In the soft build every LLR ``x`` is stored as a four-bit sign-magnitude
value. The sign is the input's sign bit ``x[5]``. The magnitude is
``min(7, (|x| * scale + 8) >> 4)``, where ``|-32|`` is 32 and ``scale`` is the
frame's eight-bit scale with four fraction bits. The scale has at most three
one bits, so the product is at most three shifted copies of ``|x|`` added. A
negative input whose magnitude rounds to zero keeps sign 1 (a negative zero).
The channel value of the position is ``L = -mag`` for sign 1 and ``+mag``
for sign 0.

The hard build stores the input bit.

Output frame format
-------------------

A frame leaves as 120 beats. Beat ``k`` carries information row ``2k`` in
``tdata[238:0]`` and row ``2k+1`` in ``tdata[477:239]``, with column ``c`` at
bit ``c`` of its field. Beat 119 carries row 238 alone and its upper field is
zero. A bit is 1 where the decoded bit is 1.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - Meaning
   * - 0
     - Start of frame, high on beat 0 only
   * - 1
     - Upper row valid, high on beats 0 to 118
   * - 33:2
     - Status word on beat 119, zero on other beats

``tlast`` is high on beat 119. While ``m_axis_info_tready`` is high, the
beats of a frame are valid in consecutive cycles. After a datapath reset in
the middle of an output frame, the frame's remaining beats are never sent, so
a receiver must discard an unfinished frame when it sees a beat with
``tuser[0]`` high.

Status word
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``seq``
     - Sequence number of the frame's start-of-frame beat
   * - 19:16
     - ``halves``
     - Half-iterations run (2 to 8, or 2 to 12 in the six-iteration mode)
   * - 20
     - ``early``
     - The decode stopped early
   * - 29:21
     - ``fails``
     - Codewords that failed in the last half-iteration run (0 to 256)
   * - 30
     - ``uncorrectable``
     - ``fails`` is nonzero, or some row 0 to 255 of the output decisions is
       not a codeword
   * - 31
     - reserved
     - Zero

Rows are checked as well as failures counted, because a miscorrection in the
last (column) half-iteration leaves every column decoded and some rows wrong.

Decoding
--------

The decoder follows "30% Reach Increase via Low-complexity Hybrid HD/SD FEC
and Nonlinearity-tolerant 4D Modulation" (section II), with the code
parameters given there. Each frame is decoded in up to eight half-iterations ``h`` (0 to 7), or
twelve (0 to 11) in the six-iteration mode. Even halves decode every row, odd
halves every column. Half ``h`` belongs to
iteration ``k = floor(h/2) + 1``. A frame with ``N`` iterations runs halves
0 to ``2N - 1`` unless it stops early.

For each bit the frame store keeps the channel value ``L`` and, in the soft
build, a state of two bits: the decision ``h`` and the flag ``f`` that the
bit's last decode succeeded. The hard build keeps ``h`` only. In half 0 the
stored state is not used, because it still holds an older frame.

Codeword position
~~~~~~~~~~~~~~~~~

A codeword's position ``j`` is the column index for a row codeword and the
row index for a column codeword. The syndromes of a 256-bit word ``y`` are
``S1 = sum over j < 255 of y_j alpha^(254-j)`` and
``S3 = sum over j < 255 of y_j alpha^(3(254-j))``, with ``alpha = 0x02``,
and the parity ``p`` is the XOR of all 256 bits.

Soft lane algorithm
~~~~~~~~~~~~~~~~~~~

The weight ``Wt(h)`` used in half ``h`` (1 to 11) is ``w_j`` with
``j = floor((h-1)/2) + 1``. Halves 1 and 2 use ``w_1``, halves 3 and 4 use
``w_2``, halves 5 and 6 use ``w_3``, halves 7 and 8 use ``w_4``, halves 9 and
10 use ``w_5`` and half 11 uses ``w_6``. The result of a half-iteration in
iteration ``j`` is thereby scaled by ``w_j`` when the next half forms its
reliabilities. The threshold ``T_k`` and the window test use the current
iteration ``k`` (1 to 6).

Each lane decodes one codeword as follows.

1. The scaled reliability of each bit is ``SR = Wt(h) * mu + L``. ``mu`` is 0
   in half 0 and where ``f = 0``, +1 where ``f = 1`` and ``h = 0``, and -1
   where ``f = 1`` and ``h = 1``. ``|SR|`` is at most 35.
2. The hard input ``y`` of a bit is 1 where ``SR < 0`` and 0 where
   ``SR > 0``. Where ``SR = 0`` it is the stored ``h``, or the channel sign
   bit in half 0.
3. A bit is highly reliable where ``|SR| >= T_k``.
4. The least reliable position ``b`` is the position of the smallest
   ``|SR|``, the lowest position on a tie.
5. Attempt A decodes ``y``. Attempt B decodes ``y`` with bit ``b`` flipped,
   from ``S1 + alpha^(254-b)``, ``S3 + alpha^(3(254-b))`` and ``p`` inverted.
   For ``b = 255`` only ``p`` changes.
6. Each attempt runs the extended decode below. The net flips of A are its
   decoder flips. The net flips of B are ``b`` together with its decoder
   flips, combined by exclusive-or.
7. While ``k <= l`` (the window), an attempt that decoded is vetoed if one
   of its net flips is a highly reliable bit. An attempt that failed to
   decode is never vetoed.
8. A is chosen if it decoded and was not vetoed. Otherwise, if A failed to
   decode, B is chosen if it decoded and was not vetoed. Otherwise the
   codeword fails.
9. A codeword that succeeds writes ``h = y XOR net flips`` and ``f = 1`` for
   every bit. A failed codeword writes ``h = y`` and ``f = 0``.

Extended decode
~~~~~~~~~~~~~~~

The number of errors ``e`` in positions 0 to 254 is found from ``S1`` and
``S3`` in closed form.

.. list-table::
   :header-rows: 1

   * - Syndromes
     - Result
   * - ``S1 = 0``, ``S3 = 0``
     - ``e = 0``
   * - ``S1 != 0``, ``S3 = S1^3``
     - ``e = 1``, locator ``X1 = S1``
   * - ``S1 != 0``, ``S3 != S1^3``
     - ``c = (S3 + S1^3) / S1^3``. If the trace of ``c`` is 1 the decode
       fails. Otherwise ``y0^2 + y0 = c``, ``X1 = S1 y0``,
       ``X2 = X1 + S1`` and ``e = 2``
   * - ``S1 = 0``, ``S3 != 0``
     - Decode fails

A locator ``X`` stands for position ``254 - log_alpha(X)``. The overall
parity then decides the flips.

.. list-table::
   :header-rows: 1

   * - ``e``
     - ``p`` even
     - ``p`` odd
   * - 0
     - No flip
     - Flip position 255
   * - 1
     - Flip ``X1`` and position 255
     - Flip ``X1``
   * - 2
     - Flip ``X1`` and ``X2``
     - Decode fails

At most two positions flip, so a successful decode always leaves a word with
zero syndromes and even parity.

Hard lane algorithm
~~~~~~~~~~~~~~~~~~~

The hard build decodes the stored ``h`` (the channel bit in half 0) with
attempt A alone and no veto. A successful codeword writes ``h`` with its
flips applied, and a failed one writes ``h`` unchanged.

Lane reports
~~~~~~~~~~~~

Every decoded codeword reports the following.

.. list-table::
   :header-rows: 1

   * - Report
     - Meaning
   * - ok
     - The codeword succeeded
   * - vetoed
     - A was vetoed, or A failed to decode and B was vetoed (always 0 in the
       hard build)
   * - changed
     - A net flip was applied, or some bit has ``y`` different from its stored
       ``h`` (the channel sign in half 0)
   * - corrected ones
     - Positions with channel sign 1 and new ``h = 0``
   * - corrected zeros
     - Positions with channel sign 0 and new ``h = 1``

Early stop
~~~~~~~~~~

With early stop enabled, a frame stops after half ``h`` (``1 <= h <= 2N-2``)
when all of the following hold:

* every codeword of half ``h`` and of half ``h - 1`` succeeded,
* no codeword of half ``h`` changed,
* in the soft build, every later half ``h'`` up to ``2N - 1`` has
  ``Wt(h') >= Wt(h)``.

The decisions then form a product codeword, and every later half would see
the same hard inputs and leave them unchanged. The output bits are therefore
the same with early stop on or off, and only ``halves`` and ``early`` in the
status word and the monitor counts of the skipped halves differ. Skipped
halves keep their slots, so the latency does not change.

Schedule and timing
-------------------

All figures are clock cycles.

Slots
~~~~~

A free-running counter divides time into slots of 16 cycles. Slots
alternate between two channels, so that two frames are decoded at once. The
counter starts with the datapath, so slot starts fall in cycles
``c0 + 15 + 16m``, where ``c0`` is the first cycle after ``rst_n`` is sampled
high. A
frame that starts at slot start ``S`` reads stripe ``i`` (0 to 15) of half
``h`` in cycle ``S + 32h + i``. A stripe is 16 rows (even ``h``) or 16
columns (odd ``h``). The decoded stripe is written back exactly 16 cycles
later, in the other channel's slot.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Frame store read path (RAM read, set selection, rotation, transpose)
     - 4
   * - Lane
     - 10
   * - Frame store write path (inverse transpose and rotation, RAM write)
     - 2
   * - Read to write-back
     - 16

The last write of half ``h`` lands one cycle before the first read of half
``h + 1``. A frame holds its channel for 16 slots (256 cycles) in the
four-iteration mode and 24 slots (384 cycles) in the six-iteration mode,
whatever its iteration count. Halves beyond ``2N - 1`` and halves after an
early stop are skipped, and their slots stay with the frame.

Frame-store requests
~~~~~~~~~~~~~~~~~~~~

The frame store is built as 16 bank columns and 16 lane ends. Bank column
``b`` holds bank ``b`` of all four frame sets, with the RAM controls of
their channel and state arrays. Every request reaches the bank columns
through a register of each column's own, so it is presented ahead of the
RAM access, and the RAM controls are registered once more. The tables below
give the timing of each user at the frame store's ports, with ``T`` the
cycle of the RAM access. An engine read in cycle ``T`` is the read of the
stripe in the schedule above, and its write-back lands in ``T + 16``.

.. list-table::
   :header-rows: 1

   * - User
     - Request
     - Data
     - RAM access
   * - Engine read
     - ``T - 2`` (``rd_req_valid``, ``rd_req_tag``)
     - to the lanes in ``T + 4``
     - read in ``T``
   * - Write-back
     - ``T - 2`` (``eng_out_valid``, ``eng_out_tag``)
     - from the lanes in ``T - 2``
     - write in ``T``
   * - Ingress write
     - ``T - 2`` (``ch_wr_valid``, ``ch_wr_set``, ``ch_wr_stripe``,
       ``ch_wr_stair``, ``ch_wr_half``)
     - ``T - 1`` (``ch_wr_data``)
     - write in ``T``
   * - Egress read
     - ``T - 2`` (``eg_rd_valid``, ``eg_rd_set``, ``eg_rd_stripe``,
       ``eg_rd_stair``, ``eg_rd_half``)
     - to egress in ``T + 2``
     - read in ``T``

A tile ``(R, C)`` of 16 by 16 cells lives in bank ``(R + C) mod 16`` at
address ``R``. A row stripe ``R`` reads address ``R`` of every bank and a
column stripe ``C`` address ``(b - C) mod 16`` of bank ``b``. Each bank
column orients its own tile, transposed for a column stripe, so that row
``a`` of the oriented tile of bank ``b`` becomes word ``b`` of lane ``a``.
Each lane end then rotates its 16 words by the stripe number into
codeword order. The write-back runs the other way: each lane end rotates
its words back, and each bank column takes row ``a`` of its tile from
word ``b`` of lane ``a`` and transposes it back for a column stripe. The
lane ends take the stripe of that rotation from ``eng_out_tag_early``, the
engine's tag one cycle ahead of ``eng_out_tag`` (``T - 3``), into registers
of their own.

Ingress and egress exchange rows with the frame store in bank order. Word
``b`` of row ``a`` of a stripe ``R`` (16 cells) is row ``16R + a`` at
columns ``16((b - R) mod 16)`` to ``16((b - R) mod 16) + 15``, so ingress
rotates each row by ``R`` as it enters its staging registers, and egress
registers the rows it reads and rotates them back. Egress's read data
therefore reach its stripe buffers ``MGW_EG_RD_LAT + MGW_EG_ROT_LAT = 6``
cycles after its request.

The early stop is decided before the next half's first read is requested.
Each lane gives every stripe's success and changed flags
``MGW_LANE_FLAG_LAT = 9`` cycles after its input, one cycle ahead of its
output register, and the scheduler registers them. A skipped half makes no
RAM access.

In the staircase mode an ingress write or egress read with its stair bit
set uses only the eight banks of half ``ch_wr_half`` (``eg_rd_half``) of
the set, at address ``8s + r`` for tile row ``r`` of a block in slot ``s``.
Words of the other half are ignored on a write and undefined on a read.
An engine stripe ``t`` of pair ``p`` (tag field ``STAIR`` set) takes
``B_p`` from bank half ``p mod 2`` at address ``8 floor(p/8) + t`` as it
is, and ``B_{p-1}`` transposed from the other half, at address
``8 floor(q/8) + ((b - t) mod 8)`` in bank ``b`` with ``q = p - 1``. Each
lane end rotates its words by ``t`` and moves word ``w`` across the halves
when ``(w mod 8) + t >= 8`` holds for an odd ``p`` or fails for an even
``p``. The write-back mirrors this. The state store of a half whose first-decode flag is set is
not enabled, and a write-back writes only the halves whose write enables
are set.

Each bank column leaves reset one cycle after ``rst_n`` is released, so
the frame store takes no request in the first cycle after it, and a
request in the first cycle of a reset never reaches a RAM. Every store of
every frame set has at most one user in each cycle, and in the staircase
mode every store of every group (the eight banks of one half of a set).

Decode start
~~~~~~~~~~~~

The last row stripe of a frame is written to the frame store 4 cycles after
beat 127 is accepted. The frame then considers the first two
slot starts strictly after that write. It starts at the first of them whose
channel is free and whose frame set egress has finished reading before that
slot start. If neither qualifies, the frame is dropped at the second and counted
(DROP_DECODE). The wait from the last write to the start is therefore at most
32 cycles. With egress ready this drop never happens.

The decision for slot start ``S`` is taken in cycle ``S - 1``. A frame set is
being read by egress from the decode start of the frame that last started
in it until beat 111 of that frame is first valid on ``m_axis_info``. The
set counts as read at slot start ``S`` when that beat was first valid in
cycle ``S - 2`` or earlier, so a stall of ``m_axis_info`` before beat 111
keeps the set busy.

In the six-iteration mode the decode start is measured from the start of
frame, because with ``G = 96`` the fill of a slow frame can end close to the
fill of a fast frame after it. A frame whose start-of-frame beat was accepted
in cycle ``t0`` considers the first two slot starts strictly after cycle
``t0 + 227`` (``t0 + 127 + G + 4``, the latest its last stripe write can
land), with the channel, frame-set and drop rules above. With start-of-frame
beats at least 192 cycles apart and egress ready the channel of the frame two
places earlier is free again by then, the wait after ``t0 + 227`` is at most
32 cycles and this drop never happens.

Latency
~~~~~~~

Egress launches a frame 435 cycles after its start-of-frame beat was accepted
and presents the frame's first beat 6 cycles later. The latency from the
start-of-frame handshake to the first output beat is therefore 441 cycles for
every frame when egress is ready. In the six-iteration mode the launch is
643 cycles after the start of frame (227 + 32 + 384) and the latency 649
cycles. In either mode it does not depend on gaps inside or between frames,
on the wait for a slot, on the iteration count or on early stop.

Egress sends frames in the order they started decoding, each at its launch
time or, when the previous frame is still being sent because of
backpressure, in the cycle after the previous frame's last beat is accepted
(``L + 1`` for a last beat accepted in cycle ``L``). The first beat is valid
6 cycles after the launch in either case. Latency returns to 441 (649) once
egress has caught up.

Egress requests a frame's first stripe two cycles before its launch, when
the frame store holds the frame's final decisions. While the previous frame
is still being sent, the request can come earlier, once the previous frame's
last stripe has been read and checked, so that the launch still follows the
previous frame's last beat by one cycle.

Throughput
~~~~~~~~~~

With egress ready, frames may arrive back to back (one beat per cycle) with
four iterations, and ``s_axis_llr_tready`` never falls and no frame is
dropped. In the six-iteration mode the same holds for frames whose
start-of-frame beats are at least 192 cycles apart, with six iterations and
the beats of each frame either back to back or spread over up to
``127 + G`` cycles. This is two thirds of the four-iteration rate. Starts of
frame closer together are dropped by the rules below and counted.

Frame sets and drops
~~~~~~~~~~~~~~~~~~~~

The block holds four frame sets in ring order. A start of frame takes the set
at the fill pointer, which then moves to the next set of the ring, and the
set is free again once its frame is launched to egress, dropped or aborted.
A set is freed in the cycle of the launch, in the slot start of a drop at
decode start, or in the cycle of the abort. A start of frame accepted in
cycle ``t`` finds no set free when the set at the fill pointer was not freed
in a cycle before ``t``, so a start of frame in the cycle of the launch finds
the set busy and one in the next cycle finds it free. An aborted frame
gives its set back to the fill pointer. The set's decision store stays in use until egress has
read it, and a frame that would start decoding into a set still being read
is dropped at its decode start. Both drops keep frame order: frames that are
not dropped leave in input order.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Four-iteration mode
     - Six-iteration mode
   * - CTRL bit 7
     - 0 (reset)
     - 1
   * - Iterations ``N``
     - 1 to 4
     - 1 to 6
   * - Window ``l``
     - 0 to 4
     - 0 to 6
   * - Half-iterations
     - up to 8
     - up to 12
   * - Idle allowance ``G``
     - 16
     - 96
   * - Channel hold
     - 16 slots
     - 24 slots
   * - Decode start considered after
     - The last stripe write
     - ``t0 + 227``
   * - Launch
     - ``t0 + 435``
     - ``t0 + 643``
   * - Latency
     - 441
     - 649
   * - Start-of-frame spacing at full rate
     - 128
     - 192

The staircase-code mode (CTRL bit 3) is a third mode with figures of its
own, given in `Staircase-code mode`_. The mode of a frame is given by the
mode bits of the configuration it takes at its start of frame, after any
commit that the start of frame takes. The window
resets to 4, the largest value of the four-iteration mode, so you should
write l = 6 together with the mode bit when you select the six-iteration
mode. The measured gain of the larger window is in ``doc/ber.rst``. The decoder
runs in one mode at a time, the running mode, because a four-iteration frame
that follows a six-iteration one would be due at egress before it.

The decoder holds a frame from its accepted start of frame until the frame
leaves. A frame leaves in the cycle of its framing error (the cycle of the
offending beat, or cycle ``t0 + 127 + G`` for an overrun), at the slot start
at which it is dropped (DROP_DECODE), or in the cycle in which its last
output beat is accepted. A start of frame accepted in cycle ``t`` finds the
decoder empty when every frame it held has left in a cycle before ``t``.

A start of frame whose mode is not the running mode is dropped while the
decoder holds any frame. It is handled like a start of frame that finds no
set free: it is counted in DROP_SOF, takes a sequence number and any pending
commit, sets the frame-dropped interrupt, and its beats are discarded
without a framing check. A start of frame that finds the decoder empty is
never dropped for its mode. Its frame runs in its own mode, which becomes
the running mode. The decoder is empty after ``rst_n``, so the first frame
after a datapath reset runs in the mode of its configuration.

A mode change therefore drains the decoder, whether it comes from a commit or
from ``presetn``, which returns the configuration to the four-iteration reset
values while six-iteration frames may be in flight. With egress ready the
last old frame leaves 768 cycles after its start of frame in the
six-iteration mode and 560 in the four-iteration mode, so the first start of
frame of the new mode can be accepted 769 or 561 cycles after it. Under
backpressure the drain lasts longer. Every frame that is not dropped keeps
its order and its latency.

Staircase-code mode
-------------------

With CTRL bit 3 set, the decoder runs a staircase code on the same lanes,
frame store and engine. The stream is a chain of blocks of 128 x 128 bits
instead of a sequence of independent frames, and the decoder slides a
window of seven blocks along the chain, decoding each block four times with
the block before it and four times with the block after it. A block leaves a
fixed 348 cycles after its start of frame. Both builds have the mode: the
soft build runs the soft lane algorithm and the hard build iBDD.

Staircase code
~~~~~~~~~~~~~~

The chain is blocks ``B_j`` of 128 rows and 128 columns. Row ``r`` of
``[B_{j-1}^T | B_j]`` is a codeword of the component code of the product
modes (extended BCH(256,239), same positions and syndromes): position
``q < 128`` holds ``B_{j-1}[q][r]``, bit ``r`` of column ``q`` of the
previous block, and position ``128 + c`` holds ``B_j[r][c]``. Columns 0 to
110 of a block are information, columns 111 to 126 the BCH parity and
column 127 the overall parity, so a block carries 14,208 information bits
and the rate is 111/128. Pair ``p`` means the 128 codewords of
``[B_{p-1}^T | B_p]``. Every bit of ``B_j`` lies in one codeword of pair
``j`` (its row) and one of pair ``j + 1`` (its column). The encoder starts a
chain from ``B_{-1} = 0``.

Block stream
~~~~~~~~~~~~

A block is a frame of 32 beats on ``s_axis_llr``. Beat ``k`` carries rows
``4k`` to ``4k + 3``. LLR ``i`` of the beat (``tdata[6i+5:6i]``, or
``tdata[i]`` in the hard build) is row ``4k + floor(i/128)``, column
``i mod 128``. The first beat has ``tuser[0]`` high and beat 31 has
``tlast`` high, and no other beat has either.

The idle allowance ``G_S`` is 8 cycles, so beat 31 of a block whose start of
frame is accepted in cycle ``t0`` must be accepted by cycle ``t0 + 39``. The
framing errors are those of the product modes with beat 31 in place of beat
127: ``tlast`` on beats 0 to 30, no ``tlast`` on beat 31, a start of frame
on beats 1 to 31 and an overrun at the end of cycle ``t0 + 39``. An aborted
block is discarded and counted in FRAMING_ERR. A start of frame that is
accepted and not dropped is a block start. Every accepted start of frame
takes a sequence number, as in the product modes.

Chains
~~~~~~

A chain starts with the first block completed (its beat 31 accepted) after
``rst_n``, after a flush has ended, or after a change to the staircase mode.
Block starts of a chain must come at most ``P = 40`` cycles apart. The chain
breaks in two ways, at a cycle ``X``:

* A block that starts after a completed block of the chain is aborted.
  ``X`` is the cycle of the offending beat, or ``t0 + 39`` for an overrun.
* No block starts in cycles ``t0_e + 1`` to ``t0_e + 40``, where ``t0_e``
  is the start of the last block. ``X`` is ``t0_e + 40``.

The last block completed before the break is the chain end ``e``. A block
aborted before any block of a chain has completed breaks nothing, because
there is no chain yet. Every break is counted in CHAIN_BREAKS and sets
IRQ_STATUS bit 5.

Decode schedule
~~~~~~~~~~~~~~~

When block ``k`` of a chain completes in cycle ``t_last``, its last 16 rows
are written to the frame store in cycle ``t_last + 4`` and step ``k`` starts
in cycle ``T_k = t_last + 5``. Steps of a chain are therefore 32 to 48 cycles
apart. A step has four slots of 8 cycles, which decode pairs in this order:

.. list-table::
   :header-rows: 1

   * - Slot
     - Pair
     - Decode of the pair
   * - 0
     - ``k - 4``
     - 3
   * - 1
     - ``k - 2``
     - 2
   * - 2
     - ``k``
     - 1
   * - 3
     - ``k - 5``
     - 4

Stripe ``t`` of a pair (0 to 7) is its codewords ``16t`` to ``16t + 15``, one
on each lane. Stripe ``t`` of slot ``i`` is read in cycle ``T_k + 8i + t``
and written back 16 cycles later, with the 4/10/2 split of the product
modes. Pair ``p`` is thus decoded in steps ``p``, ``p + 2``, ``p + 4`` and
``p + 5``, and any two pairs decoded within 24 cycles of each other share no
block, so a read never overtakes the write-back of a block it needs.

Decode ``d`` of pair ``p`` runs when ``B_{p-1}`` and ``B_p`` are both
blocks of the chain, ``p`` is not the chain's first block, and ``d`` is at
most the iteration count ``N`` of block ``p``. Otherwise its slot is kept
and makes no frame-store access. Pair ``p`` runs with the configuration of
block ``p``. Decode ``d`` uses the soft lane algorithm of the product modes
with ``SR = w_d * mu + L``, the threshold ``T_d`` and the veto while
``d <= l``. There is no early stop, and CTRL bit 8 has no effect.

A bit read for its first decode takes ``mu = 0`` and, where ``SR = 0``, the
channel sign, as half-iteration 0 does, and its state is not read from the
frame store. This applies to positions 128 to 255 (block ``B_p``) in decode
1 of every pair, and to positions 0 to 127 in decode 1 of pair ``c + 1``,
where ``c`` is the chain's first block. Every other bit takes ``h`` and
``f`` from its last decode, in whichever pair that was.

A block that no decode writes still gets its decisions before it is sent.
In a chain of one block ``c``, the slot of pair ``c + 1``'s decode 1 (step
``c + 1``, slot 2) runs with every lane result forced to failure and writes
only ``B_c``, which gets ``h`` equal to the channel sign bit and ``f = 0``.

Flush
~~~~~

At a break the decoder flushes the chain: it runs the steps ``e + 1`` to
``e + 6`` that the chain still needs, one every 32 cycles, skipping every
pair with a missing block, so that every block of the window is decoded to
the end and sent at its launch time.

.. list-table::
   :header-rows: 1

   * - Step
     - Start
   * - ``e + 1``
     - ``T_{e+1} = max(T_e + 32, X + 5)``
   * - ``e + m`` (``m`` = 2 to 6)
     - ``T_{e+1} + 32(m - 1)``

The flush ends at ``F = T_{e+6}``. A start of frame accepted in any cycle
from ``X`` to ``F - 1`` is dropped and counted in DROP_SOF, takes a sequence
number and any pending commit, sets the frame-dropped interrupt and has its
beats discarded without a framing check. This includes the start of frame
that cuts a block in cycle ``X``. A start of frame in cycle ``F`` or later
begins a new chain.

Frame-store mapping
~~~~~~~~~~~~~~~~~~~

Every block start takes a block number, 0 for the first after ``rst_n``,
aborted blocks included. A group is the eight banks ``8h`` to ``8h + 7`` of
one frame set, so the frame store holds eight groups of two block slots.
Block ``j`` lives in group ``j mod 8``: set ``floor(j/2) mod 4``, bank half
``h = j mod 2`` and block slot ``s = floor(j/8) mod 2``. Its tile ``(r, c)``
(``r, c`` = 0 to 7) is in bank ``8h + ((r + c) mod 8)`` at address
``8s + r``. There is no allocator in the mode, and ingress never drops a
block for want of space.

Every store of every group has at most one user in any cycle. Ingress
writes block ``k + 1``'s channel store, 16 rows every 4 beats. A step reads
the channel and state stores of the current pair's two groups and writes
back the state of the pair two slots earlier. Egress copies ``B_j`` from its
group's state store within ``[T_{j+6} + 48, T_{j+8} + 32)``. A half read for
its first decode leaves its state store free. The first channel write of
block ``k + 2`` comes at least 4 cycles after step ``k``'s last read of
block ``k - 6``, which shares its group.

Egress copy and latency
~~~~~~~~~~~~~~~~~~~~~~~

``B_j``'s decisions are final 48 cycles after step ``j + 6`` starts. Egress
reads tile row ``s`` (rows ``16s`` to ``16s + 15``) of ``B_j`` from the frame
store in cycle ``C_j + 2s``, with ``C_j = T_{j+6} + 48``, and copies it into
its block store, which has eight slots (slot ``j mod 8``). ``T_{j+6}`` is
the step's start in the chain or in the flush, so every block of a chain is
copied. The copies also check the row codewords of pair ``j``: the copy of
``B_{j-1}`` accumulates the syndromes and parity of each codeword's first
128 positions, and the copy of ``B_j`` adds the rest and tests for zero.

A block is sent from the store at a fixed launch time. Block ``j`` whose
start of frame was accepted in cycle ``t0`` is launched in cycle
``t0 + 342`` and its first beat is valid in cycle ``t0 + 348`` when egress
is ready, so the latency ``LAT_S`` from the start-of-frame handshake to the
first output beat is 348 cycles for every block. It does not depend on gaps
within ``G_S``, on ``N``, on the block's place in its chain or on a flush.
Blocks leave in the order they started, each once. Behind a block still being
sent, the first beat follows that block's last beat without a gap: it is
valid in cycle ``max(t0 + 348, a + 1)``, where ``a`` is the cycle in which
the previous kept block's last beat is accepted. Blocks sent back to back
therefore leave back to back.

A block's store slot must be free when its copy begins. Block ``j`` is
dropped at its copy when slot ``j mod 8`` still holds a block, that is, when
the last block kept in that slot (normally block ``j - 8``) had not
presented its beat 28 on ``m_axis_info`` in any cycle up to ``C_j - 1``. A dropped block is counted in DROP_EGRESS, sets
the frame-dropped interrupt, leaves the decoder in cycle ``C_j`` and is never
sent. The blocks after it are sent in order.

Egress sends 32 beats a block, which is the input's own rate when blocks
come back to back, so the time lost to a stall of ``m_axis_info`` is made
up only through gaps in the input (about 2.8 cycles a block at the line
rate). The tolerance is cumulative: with blocks back to back, stalls adding
up to 155 cycles drop nothing, and further stall cycles drop blocks.

Output blocks
~~~~~~~~~~~~~

A block leaves as 32 beats on ``m_axis_info``. Beat ``k`` carries
information rows ``4k`` to ``4k + 3`` of the block, row ``4k + i`` in
``tdata[111i+110:111i]`` with column ``c`` at bit ``111i + c``, and
``tdata[477:444]`` is zero.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - Meaning
   * - 0
     - Start of frame, high on beat 0 only
   * - 1
     - High on every beat
   * - 33:2
     - Status word on beat 31, zero on other beats

``tlast`` is high on beat 31. While ``m_axis_info_tready`` is high, the
beats of a block are valid in consecutive cycles. The status word of a block
differs from that of a frame:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``seq``
     - Sequence number of the block's start-of-frame beat
   * - 19:16
     - ``decodes``
     - Decodes run that wrote the block: those of pair ``j`` unless the
       block starts its chain, plus those of pair ``j + 1`` unless it ends
       its chain (0 to 8, and 0 for a block written by the forced failure)
   * - 20
     - ``chain_start``
     - The block is the first of its chain, so pair ``j`` is neither
       decoded nor checked
   * - 29:21
     - ``fails``
     - Failed codewords of the last decode run of pair ``j`` plus those of
       the last decode run of pair ``j + 1`` (0 to 256)
   * - 30
     - ``uncorrectable``
     - ``fails`` is nonzero, a row codeword of pair ``j`` is not a
       codeword, or the block was written by the forced failure
   * - 31
     - ``chain_end``
     - The block is the last of its chain

The row check catches a miscorrection in a block's last decode, which leaves
every codeword of the decode successful and the block wrong.

Throughput and the mode rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With egress ready, blocks may arrive back to back (32 beats, one a cycle)
or spread within their allowance, and ``s_axis_llr_tready`` never falls and
no block is dropped. At 250.7 Gb/s a block arrives every 34.8 cycles on
average.

The staircase mode is a third running mode beside the four- and
six-iteration modes, with the rule of `Modes`_: a start of frame whose mode
is not the running mode is dropped (DROP_SOF) while the decoder holds any
frame or block. A block is held from its accepted start of frame until it
leaves: at its abort, at its drop at the copy (cycle ``C_j``), or when its
last output beat is accepted. The mode of a frame is the staircase mode when
CTRL bit 3 of its configuration is set, otherwise the six-iteration mode when
bit 7 is set, otherwise the four-iteration mode. A change out of the mode
therefore waits for the chain to break by its timeout, for the flush, and for
the last block to leave, 379 cycles after its start of frame with egress
ready. ``presetn`` returns CTRL to the four-iteration reset value while
blocks are in flight, which is handled the same way, and blocks already
accepted keep the configuration they carry.

Encoder
-------

The streaming product encoder ``mgw_enc`` turns 120 beats of information rows
on ``s_axis_enc`` into a 128-beat coded frame on ``m_axis_enc``. It is the
same in both builds and shares only the datapath reset and the monitor with
the decoder.

Encoder frame formats
~~~~~~~~~~~~~~~~~~~~~

Input beat ``k`` (0 to 119) carries information row ``2k`` in
``s_axis_enc_tdata[238:0]`` and row ``2k+1`` in ``tdata[477:239]``, with
column ``c`` at bit ``c`` of its field. Beat 119 carries row 238 alone, and
its upper field is ignored. The first beat has ``tuser[0]`` high and beat
119 has ``tlast`` high.

Output beat ``k`` (0 to 127) carries coded row ``2k`` in
``m_axis_enc_tdata[255:0]`` and row ``2k+1`` in ``tdata[511:256]``, with
column ``c`` at bit ``c``. This is the layout of ``s_axis_llr_tdata`` in the
hard build, so an encoder output beat can be sent to a hard-build decoder as
it is. ``tuser[0]`` is high on beat 0 only and ``tlast`` on beat 127 only.

Coded rows 0 to 238 are the information rows, each extended with its 16 BCH
parity bits in positions 239 to 254 and its overall parity in position 255.
Rows 239 to 255 hold the column parity: column ``c`` (0 to 255), read from
row 0 to row 255, is the codeword whose information is rows 0 to 238 of that
column. Both follow the component code of the input frame format, so that
position ``j < 255`` holds the coefficient of ``x^(254-j)`` of
``m(x) x^16 + (m(x) x^16 mod g(x))``, where ``m(x)`` has the 239
information bits of the row or column, position 0 as its highest term, and
``g(x)`` is the generator polynomial of the narrow-sense BCH(255,239) code.
Every row and every column of an output frame is a codeword. Output beat 119
carries information row 238 and the first parity row, row 239.

Encoder timing
~~~~~~~~~~~~~~

With ``m_axis_enc_tready`` high, the output beat that carries the rows of an
input beat accepted in cycle ``t`` is valid in cycle ``t + 3``. The eight
parity beats 120 to 127 follow beat 119 in consecutive cycles. For frames
without framing errors and with ``m_axis_enc_tready`` high,
``s_axis_enc_tready`` is low for exactly the eight cycles after beat 119 of
a frame is accepted and high otherwise, so frames sent back to back are
encoded at one frame every 128 cycles.

Backpressure on ``m_axis_enc`` stops the encoder without losing or repeating
a beat, and ``m_axis_enc`` keeps its data, user and last bits stable while
``tvalid`` is high and ``tready`` low. The encoder holds a beat accepted in
a cycle in which ``m_axis_enc_tvalid`` is high and ``m_axis_enc_tready`` is
low, and ``s_axis_enc_tready`` is then low from the next cycle up to and
including the next cycle in which ``m_axis_enc_tready`` is high. Outside a
datapath reset it is low for no other reason than these and the framing
cases below. With ``m_axis_enc_tready`` high, ``s_axis_enc_tready`` is low
for ``127 - k`` cycles after a beat ``k`` that ends a frame's information is
accepted, and for ``129 - b`` cycles after a start of frame that cuts a frame
at beat ``b`` (``256 - b`` cycles if it also carries ``tlast``).

Encoder framing
~~~~~~~~~~~~~~~

An encoder frame has no idle allowance: the input may pause for any number
of cycles inside a frame. Every frame that starts is completed to 128 output
beats and is a codeword. Information rows that a cut frame lacks are sent as
zero rows, and the encoder does not accept input while it sends them or its
parity beats.

.. list-table::
   :header-rows: 1

   * - Event on an accepted beat
     - Outcome
   * - Start of frame outside a frame
     - Beat 0 of a new frame.
   * - Beat without start of frame outside a frame
     - Discarded without a count. This covers beats after a complete frame
       and after a framing error.
   * - ``tlast`` on beat 119
     - The frame's information is complete.
   * - ``tlast`` on beat 0 to 118 (beat 0 is a start of frame that also
       carries ``tlast``)
     - Framing error. The beat is encoded, the rows up to 238 are zero, and
       later beats are discarded until the next start of frame.
   * - No ``tlast`` on beat 119
     - Framing error. The beat is encoded, the frame is complete, and later
       beats are discarded until the next start of frame.
   * - Start of frame on beat 1 to 119 of a frame in progress
     - Framing error for the frame in progress, whose missing rows are zero.
       The beat is accepted and held, ``s_axis_enc_tready`` stays low until
       the cut frame's last beat has been encoded, and the held beat is then
       beat 0 of the next frame. If it also carries ``tlast``, that one-beat
       frame is a second framing error.

The encoder counts every framing error in ENC_FRAMING_ERR and sets
IRQ_STATUS bit 4. ENC_FRAMES counts the frames whose beat 127 was accepted
on ``m_axis_enc``.

While ``rst_n`` is low, ``s_axis_enc_tready`` and ``m_axis_enc_tvalid`` are
low, and the frame in flight, its pipeline and any held beat are abandoned.
``s_axis_enc_tready`` is high from the first cycle after ``rst_n`` is sampled
high, and a start of frame in that cycle is accepted. A receiver of
``m_axis_enc`` sees a coded frame cut by the reset as fewer than 128 beats
without ``tlast``, followed by a beat with ``tuser[0]`` high, and must
discard the unfinished frame.

Encoder staircase mode
~~~~~~~~~~~~~~~~~~~~~~

In the staircase mode the encoder turns 32 beats of information rows into
one 128 x 128 block ``B_j`` of the staircase code that the decoder takes in
its own staircase mode. Each block is encoded against the block before it,
so the blocks you send form a chain. You select the mode with ENC_CTRL bit
0. The encoder samples the bit on every start of frame it accepts, and the
frame that starts there is encoded in the mode the bit selects.

Input beat ``k`` (0 to 31) carries information rows ``4k`` to ``4k+3`` of
the block, row ``4k+i`` in ``s_axis_enc_tdata[111i+110:111i]`` with column
``c`` at bit ``111i+c``. Bits 477 to 444 are ignored. Beat 0 has
``tuser[0]`` high and beat 31 has ``tlast`` high.

Output beat ``k`` (0 to 31) carries coded rows ``4k`` to ``4k+3``, row
``4k+i`` in ``m_axis_enc_tdata[128i+127:128i]`` with column ``c`` at bit
``128i+c``. This is the layout of ``s_axis_llr_tdata`` in the hard build's
staircase mode, so an output beat can be sent to a hard-build decoder as it
is. ``tuser[0]`` is high on beat 0 only and ``tlast`` on beat 31 only.

Columns 0 to 110 of a coded row are the row's information bits, columns 111
to 126 its BCH parity and column 127 its overall parity. Row ``r`` of
``B_j`` is chosen so that the 256 bits ``B_{j-1}[q][r]`` (position ``q``,
0 to 127) followed by ``B_j[r][c]`` (position ``128+c``) form a codeword of
the component code of the product code, with the same bit order. Column
``r`` of the block before therefore takes the place of the first 128
information bits.

The first block after ``rst_n`` and the first block after every change into
the staircase mode are encoded against a zero block (``B_{j-1} = 0``), and
each of them starts a new chain. A block that a framing error cuts short
stays in the chain, and the next block is encoded against it.

Encoder staircase timing
~~~~~~~~~~~~~~~~~~~~~~~~

With ``m_axis_enc_tready`` high, the output beat that carries the rows of an
input beat accepted in cycle ``t`` is valid in cycle ``t + 3``
(``MGW_ENC_LAT_S``), for every beat of every block. The mode has no parity
beats, so for blocks without framing errors and with ``m_axis_enc_tready``
high ``s_axis_enc_tready`` never falls. Blocks sent back to back leave at
one block every 32 cycles.

Backpressure works as in the product mode. The encoder holds a beat
accepted in a cycle in which ``m_axis_enc_tvalid`` is high and
``m_axis_enc_tready`` is low, and ``s_axis_enc_tready`` is then low from
the next cycle up to and including the next cycle in which
``m_axis_enc_tready`` is high. With ``m_axis_enc_tready`` high,
``s_axis_enc_tready`` is low for the cycles in which the encoder sends the
zero rows of a cut block:

.. list-table::
   :header-rows: 1

   * - Accepted beat
     - Cycles with ``s_axis_enc_tready`` low
   * - Beat ``k`` (0 to 30) with ``tlast``, which ends the block early
     - ``31 - k``
   * - Start of frame that cuts a block at beat ``b``
     - ``33 - b``, or ``64 - b`` if it also carries ``tlast``

Encoder staircase framing
~~~~~~~~~~~~~~~~~~~~~~~~~

A block has no idle allowance at the encoder, and the input may pause for
any number of cycles inside a block. Every block that starts is completed
to 32 output beats. Rows that a cut block lacks are sent as zero
information rows, encoded like any other row.

.. list-table::
   :header-rows: 1

   * - Event on an accepted beat
     - Outcome
   * - Start of frame outside a block
     - Beat 0 of a new block.
   * - Beat without start of frame outside a block
     - Discarded without a count.
   * - ``tlast`` on beat 31
     - The block's information is complete.
   * - ``tlast`` on beat 0 to 30
     - Framing error. The beat is encoded, the rows after it are zero, and
       later beats are discarded until the next start of frame.
   * - No ``tlast`` on beat 31
     - Framing error. The block is complete, and later beats are discarded
       until the next start of frame.
   * - Start of frame on beat 1 to 31 of a block in progress
     - Framing error for the block in progress, whose missing rows are zero.
       The beat is held, ``s_axis_enc_tready`` stays low until the cut
       block's last beat has been encoded, and the held beat is then beat 0
       of the next block.

ENC_FRAMING_ERR counts each framing error and IRQ_STATUS bit 4 is set, as
in the product mode. ENC_FRAMES counts the blocks whose beat 31 was
accepted on ``m_axis_enc``.

Encoder mode changes
~~~~~~~~~~~~~~~~~~~~

A mode change is a start of frame accepted while ENC_CTRL bit 0 differs
from the mode of the frame before. If a frame of the old mode is in
progress, the start of frame cuts it as that mode's framing rules say, so it
is completed with zero rows and counts as a framing error. The beat itself is
beat 0 of the first frame of the new mode. ``s_axis_enc_tready`` is then low
from the next cycle up to and including the cycle in which the last beat of
the old mode is accepted on ``m_axis_enc``, or for exactly the next cycle if
that beat was accepted no later than the start of frame, so frames of the
two modes never mix on the output. The first beat of the new mode is valid
in the cycle after that, or ``MGW_ENC_LAT`` or ``MGW_ENC_LAT_S`` cycles after
it was accepted if that is later. If the first frame of the new mode ends
early, its framing window counts from the cycle ``MGW_ENC_LAT``
(``MGW_ENC_LAT_S``) cycles before its first beat is valid. After ``rst_n``
the encoder is in the product mode.

Encoder block store
~~~~~~~~~~~~~~~~~~~

The encoder keeps the block before in a store of eight RAM macros
(fakeram7_64x256), whatever the build. A block is cut into 8 x 8 tiles of
16 x 16 bits, and tile ``(r, c)`` of a block with slot ``s`` (0 or 1, the
slots alternate from block to block) is placed in bank ``(r + c) mod 8`` at
address ``8s + r``. The encoder reads a tile column before the first of the
four beats that need it enters and keeps it in registers for those beats. It
writes each tile row once its 16 coded rows are registered, or one cycle
later if a read takes that cycle, so each bank sees at most one access a
cycle. Tile ``(7, 0)`` is needed by the next block's first beat before it
can be written, so the encoder keeps its information bits in registers and
forwards them. The store needs no reset, because the first block of every
chain reads none of it.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Width
     - Range
     - Use
   * - Mode
     - 1
     - 0 or 1
     - Six-iteration mode when 1
   * - Staircase mode
     - 1
     - 0 or 1
     - Staircase-code mode when 1, whatever the six-iteration bit
   * - Iterations ``N``
     - 3
     - 1 to 4, or 1 to 6 in the six-iteration mode
     - Iterations run
   * - Window ``l``
     - 3
     - 0 to 4, or 0 to 6 in the six-iteration mode
     - Iterations with the miscorrection veto
   * - Early stop
     - 1
     -
     - Enables the early stop
   * - Scale
     - 8
     - At most three one bits
     - Ingress scale, four fraction bits
   * - ``w_1`` to ``w_6``
     - 5 each
     - At most three one bits
     - Weights
   * - ``T_1`` to ``T_6``
     - 6 each
     - 0 to 63
     - Thresholds

The configuration is written to shadow registers and copied to the active
set by a commit. A commit takes effect at the first start-of-frame beat
accepted on ``s_axis_llr`` after it, whether that frame is then decoded,
dropped or aborted, so that the frame a commit applies to never depends on
the occupancy of the frame sets. The frame keeps the active configuration of its start of
frame until it has left, whatever is written later.

When a value is written to the scale or a weight, the register keeps only
the three most significant one bits of the written value (0x13 becomes
0x13, 0xFF becomes 0xE0). This is the shift-and-add product of "Low
Complexity Log-Likelihood Ratio Calculation Scheme with Bit Shifts and
Summations" (section 2.4) with ``C = 3``, in the form that keeps the three
leading one bits wherever they lie. The paper's own form keeps a window of
``C`` bit positions from the leading one instead, which would turn 0x13 into
0x10.

Registers
---------

All registers are 32 bits wide at byte addresses. Reads of unused bits
return 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D475746
     - Block identifier
   * - 0x004
     - BUILD
     - RO
     - 0x00031000 (soft), 0x00031001 (hard)
     - [0] hard build, [12:8] lanes, [31:16] version
   * - 0x008
     - CTRL
     - RW
     - 0x00000144
     - [2:0] iterations, [3] staircase mode, [6:4] window, [7]
       six-iteration mode, [8] early-stop enable. A write of byte 0 clamps
       the iterations to 1 up to ``M`` (0 is written as 1) and the window to
       at most ``M``, where ``M`` is 6 if the [7] written with them is 1 and
       [3] is 0, and 4 otherwise. A write of byte 0 with [3] = 1 also clears
       [7]
   * - 0x00C
     - SCALE
     - RW
     - 0x00000007
     - [7:0] scale
   * - 0x010
     - WEIGHTS
     - RW
     - 0x08060505
     - [4:0] ``w_1``, [12:8] ``w_2``, [20:16] ``w_3``, [28:24] ``w_4``
   * - 0x014
     - THRESH
     - RW
     - 0x0D0B0706
     - [5:0] ``T_1``, [13:8] ``T_2``, [21:16] ``T_3``, [29:24] ``T_4``
   * - 0x018
     - COMMIT
     - W, R
     - 0
     - Write [0] = 1 to request a commit. Reads return [0] = commit pending.
   * - 0x01C
     - ITER56
     - RW
     - 0x0D0C0808
     - [4:0] ``w_5``, [12:8] ``w_6``, [21:16] ``T_5``, [29:24] ``T_6``
   * - 0x020
     - ACT_CTRL
     - RO
     - as CTRL
     - Active copy of CTRL
   * - 0x024
     - ACT_SCALE
     - RO
     - as SCALE
     - Active copy of SCALE
   * - 0x028
     - ACT_WEIGHTS
     - RO
     - as WEIGHTS
     - Active copy of WEIGHTS
   * - 0x02C
     - ACT_THRESH
     - RO
     - as THRESH
     - Active copy of THRESH
   * - 0x030
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] frame dropped, [1] framing error, [2] uncorrectable frame,
       [3] counter saturated, [4] encoder framing error, [5] chain break
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x038
     - SNAPSHOT
     - W
     - 0
     - Write [0] = 1 to copy every counter into its snapshot register. Reads
       return 0.
   * - 0x03C
     - ACT_ITER56
     - RO
     - as ITER56
     - Active copy of ITER56
   * - 0x040 + 8i
     - CNT_LO(i)
     - RO
     - 0
     - Snapshot of counter ``i``, bits 31:0
   * - 0x044 + 8i
     - CNT_HI(i)
     - RO
     - 0
     - Snapshot of counter ``i``, bits 47:32 in [15:0]

   * - 0x100
     - ENC_CTRL
     - RW
     - 0
     - [0] encoder staircase mode, applied at the encoder's next start of
       frame

Counter ``i`` runs from 0 to 23, so the snapshot registers end at 0x0FC.

Writes to read-only registers are ignored and do not raise ``pslverr``.
Bytes whose ``pstrb`` bit is low keep their value, and COMMIT, SNAPSHOT and
IRQ_STATUS act only when ``pstrb[0]`` is high. An access to any other
address, including one that is not a multiple of 4, raises ``pslverr``,
reads 0 and has no effect. ``prdata`` and ``pslverr`` are valid in the access
phase, and a write takes effect at the end of it. ``irq`` is high while
any bit is set in both IRQ_STATUS and IRQ_ENABLE.

Counters
~~~~~~~~

The monitor keeps 24 counters of 48 bits that saturate at ``2^48 - 1``. They
are read through their snapshot registers, which hold 0 until the first
snapshot.

The last column gives the cycle in which each event is counted, which is the
cycle that the collision rules refer to. ``t0`` and ``f`` are the cycles in
which the frame's start-of-frame beat and its last beat (beat 127, or beat 31
of a block) are accepted, and ``S`` is its decode start (see `Slots`_).
``T_k``, ``C_j`` and ``X`` are the step start, copy and break cycles of the
staircase mode.

.. list-table::
   :header-rows: 1
   :widths: 6 20 37 37

   * - ``i``
     - Name
     - Counts
     - Counted in
   * - 0
     - FRAMES_IN
     - Frames whose 128 beats were received and stored. A frame is counted
       when ``f + 4`` is no later than the cycle in which ``rst_n`` is first
       sampled low
     - ``f + 4``, as the last stripe is written
   * - 1
     - DROP_SOF
     - Frames dropped at start of frame
     - The cycle in which the start-of-frame beat is accepted
   * - 2
     - DROP_DECODE
     - Frames dropped at decode start
     - The slot start of the drop, at most ``f + 36`` (``t0 + 259`` in the
       six-iteration mode)
   * - 3
     - FRAMING_ERR
     - Framing errors
     - The cycle in which the offending beat is accepted, or ``t0 + 127 + G``
       (``t0 + 39`` for a block) for an overrun
   * - 4
     - FRAMES_OUT
     - Frames whose last beat was accepted
     - The cycle in which the last output beat is accepted
   * - 5
     - UNCORRECTABLE
     - Output frames with the uncorrectable flag
     - As FRAMES_OUT
   * - 6
     - CORR_ONES
     - Corrected ones of the last half-iteration run of each decoded frame
     - ``S + 256`` (``S + 384`` in the six-iteration mode), no later than the
       launch. ``C_j + 4`` for block ``j``
   * - 7
     - CORR_ZEROS
     - Corrected zeros, likewise
     - As CORR_ONES
   * - 8 to 11
     - FAIL_ITER1 to FAIL_ITER4
     - Failed codewords, summed over the half-iterations of iteration 1 to 4
     - ``S + 32h + 31`` for half ``h``, before the launch.
       ``T_k + 8i + 24`` for the decode in slot ``i`` of step ``k``
   * - 12 to 15
     - VETO_ITER1 to VETO_ITER4
     - Vetoed codewords, likewise
     - As FAIL_ITER
   * - 16
     - ENC_FRAMES
     - Encoder frames whose beat 127 was accepted on ``m_axis_enc``
     - The cycle in which that beat (beat 31 of a block) is accepted
   * - 17
     - ENC_FRAMING_ERR
     - Encoder framing errors
     - The cycle in which the offending beat is accepted on ``s_axis_enc``
   * - 18 to 19
     - FAIL_ITER5 to FAIL_ITER6
     - Failed codewords, summed over the half-iterations of iteration 5 and 6
     - As FAIL_ITER
   * - 20 to 21
     - VETO_ITER5 to VETO_ITER6
     - Vetoed codewords, likewise
     - As FAIL_ITER
   * - 22
     - CHAIN_BREAKS
     - Staircase chains broken by an abort or a timeout
     - ``X + 1``
   * - 23
     - DROP_EGRESS
     - Staircase blocks dropped at their copy because their egress store
       slot was still in use
     - ``C_j``

Each IRQ_STATUS bit is set by the events of its counters, in the cycle in
which they are counted: bit 0 by DROP_SOF, DROP_DECODE and DROP_EGRESS, bit 1
by FRAMING_ERR, bit 2 by UNCORRECTABLE, bit 4 by ENC_FRAMING_ERR and bit 5 by
CHAIN_BREAKS. Bit 3 is set 3 cycles after the event that brings a counter to
``2^48 - 1``.

CORR_ONES and CORR_ZEROS add, for every decoded frame, the positions where
the final decision differs from the channel sign. Their sum estimates the
pre-FEC error count. The counts are taken from the last half-iteration run
only, because every half covers all 65,536 bits once and earlier halves would
count the same channel error again.

In the staircase mode every counter of frames counts blocks. FAIL_ITERd and
VETO_ITERd add the failed and vetoed codewords of decode ``d`` of every pair,
128 codewords a pair. CORR_ONES and CORR_ZEROS add, for every block, the
positions where its final decision differs from the channel sign. They are
taken from the decode that wrote the block last, which is the later of the
last decode of pair ``j`` and the last decode of pair ``j + 1``. A block
written by the forced failure adds nothing to any of these.

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - COMMIT write and an accepted start of frame
     - The frame takes the configuration active before the write. The commit
       stays pending for the next start of frame. A commit already pending is
       taken by the frame, and the new one stays pending for the next start
       of frame.
   * - Shadow register write and a start of frame that takes a pending commit
     - The frame gets the shadow value from before the write. The write
       lands in the shadow register.
   * - SNAPSHOT write and a counter event
     - The snapshot holds the value from before the event. The event is
       counted in the live counter.
   * - IRQ_STATUS write of 1 and a new event of the same bit
     - The bit stays set.
   * - Counter saturation and any event
     - The counter stays at ``2^48 - 1`` and the saturation bit is set once.
   * - Start of frame in the first cycle after ``rst_n`` is released
     - Accepted, with sequence number 0.
   * - Start of frame that also carries ``tlast``
     - A framing error, counted once more if the beat cuts a frame in
       progress. The beat takes a sequence number and any pending commit,
       like every accepted start of frame.
   * - Encoder start of frame in the first cycle after ``rst_n`` is
       released
     - Accepted as beat 0 of a new frame.
   * - Encoder start of frame that also carries ``tlast`` and cuts a frame
     - Two encoder framing errors, counted in the same cycle.
   * - Start of frame dropped because no set is free
     - Counted in DROP_SOF only. The frame's beats are discarded without a
       framing check.
   * - Start of frame of another mode that cuts a frame in progress
     - The frame in progress is aborted (FRAMING_ERR) and the new frame is
       dropped (DROP_SOF).
   * - Start of frame of another mode in the cycle in which the last frame
       held leaves
     - Dropped. The decoder is empty from the next cycle.
   * - COMMIT write that changes the mode and a start of frame in one cycle
     - The frame takes the configuration active before the write, and its
       mode is checked against the running mode.
   * - CTRL byte 0 written with bits 3 and 7 both set
     - Staircase mode. Bit 7 is cleared and the iterations and window are
       clamped to 4.
   * - Start of frame that cuts a block after a completed block of its chain
     - The block is aborted (FRAMING_ERR), the chain breaks (CHAIN_BREAKS)
       and the new start of frame is dropped (DROP_SOF).
   * - Start of frame in cycle ``t0_e + 40`` of a chain
     - A block start of the chain. One in cycle ``t0_e + 41`` comes after
       the timeout and is dropped.
   * - Start of frame in cycle ``F - 1`` of a flush
     - Dropped. One in cycle ``F`` begins a new chain.
   * - Copy of block ``j`` and beat 28 of block ``j - 8`` first valid in
       cycle ``C_j - 1``
     - Block ``j`` is kept. If that beat is first valid in cycle ``C_j`` or
       later, block ``j`` is dropped.
   * - Block aborted while no block of a chain has completed
     - A framing error only. No chain breaks and nothing is dropped after
       it.

4D demapper
-----------

The demapper ``mgw_demap`` turns received 4D symbols into the LLR stream
that ``mgw_top`` takes on ``s_axis_llr``. Each symbol carries six label
bits, and the 64 points of the format are loaded as a table through the
demapper's own APB window, so any 64-point format whose dimensions each use
at most eight magnitudes can be demapped. The system top ``mgw_rx`` joins
the demapper to the decoder. Both blocks have the parameter ``HARD``. The
hard build emits hard bits in the layout of the hard decoder's input.

The demapper has the decoder's clock and resets: ``rst_n`` for the datapath
and ``presetn`` for the register file, both synchronous and active low.

Demapper ports
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``, ``presetn``
     - in
     - 1 each
     - Clock, datapath reset, APB-side reset
   * - ``s_axis_sym_tvalid``
     - in
     - 1
     - Symbol beat valid
   * - ``s_axis_sym_tready``
     - out
     - 1
     - Symbol beat ready
   * - ``s_axis_sym_tdata``
     - in
     - 4096
     - 128 symbols
   * - ``s_axis_sym_tuser``
     - in
     - 1
     - Group start
   * - ``m_axis_llr_tvalid``
     - out
     - 1
     - LLR beat valid
   * - ``m_axis_llr_tready``
     - in
     - 1
     - LLR backpressure
   * - ``m_axis_llr_tdata``
     - out
     - 3072 (soft), 512 (hard)
     - 512 six-bit LLRs, or 512 hard bits
   * - ``m_axis_llr_tuser``
     - out
     - 1
     - Start of frame
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - Last beat of a frame
   * - ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - as ``mgw_top``
     - APB4, with the decoder's conventions
   * - ``paddr``
     - in
     - 12
     - Byte address within the demapper window
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - as ``mgw_top``
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt
   * - ``dec_commit``
     - out
     - 1
     - One-cycle strobe when a system commit is applied. ``dec_commit`` is
       high in the cycle after the group start that applies a system commit.

Symbol stream
~~~~~~~~~~~~~

Symbol ``k`` (0 to 127) of a beat is ``tdata[32k+31:32k]``. Its four
components are eight-bit two's complement values: XI in bits 7:0, XQ in
15:8, YI in 23:16 and YQ in 31:24 of the symbol. The stream has no
``tlast``.

Three frames form a group of 32,768 symbols, which is 256 beats. A beat with
``tuser[0]`` high starts a group. Symbol ``s`` (0 to 32,767) of a group is
symbol ``s mod 128`` of the group's beat ``floor(s/128)``, and it carries the
group's LLRs ``6s`` to ``6s + 5``. LLR ``6s + b`` belongs to label bit ``b``
of the symbol, where the point labelled ``i`` has label bits
``b_j = floor(i / 2^j) mod 2``.

Groups and synchronisation
~~~~~~~~~~~~~~~~~~~~~~~~~~

After ``rst_n`` the demapper discards every beat until the first beat with
``tuser[0]`` high, which starts a group. From then on it counts the beats of
each group itself. The beat after a group's beat 255 starts the next group
whether or not it is marked (a flywheel start). A missing mark is not an
error.

Every accepted beat is held in an input register for one cycle before the
demapper looks at it. A group therefore starts in the cycle after the beat
that starts it is accepted on ``s_axis_sym``, and every rule below that
names a group start (commits, counters, interrupts, collisions and
``presetn``) refers to that cycle.

A marked beat at any other position of a group is a resynchronisation. The
old group ends in the cycle after the marked beat is accepted. What the
demapper holds of it then is discarded, except an LLR beat already valid on
``m_axis_llr`` in that cycle, which stays valid until it is taken. The
marked beat starts a new group, and the event is counted in RESYNCS. The decoder then sees a start of frame inside an open frame and
aborts that frame, as described under Framing.

At every group start, marked or flywheel, the register file first applies
a pending commit (see Table and commit). If no valid table is then in place,
the group's 256 beats are accepted and discarded, nothing of the group
leaves on ``m_axis_llr``, and the group is counted in DISCARDED. Otherwise
the group is demapped whole with the table in place at its start and counted
in GROUPS.

Demapping
~~~~~~~~~

The table has 64 entries, and entry ``i`` is the point labelled ``i``. For
each dimension ``d`` (XI, XQ, YI, YQ) an entry holds a sign ``s(i,d)`` and a
three-bit index ``j(i,d)`` into that dimension's list of eight magnitudes
``a(d,0)`` to ``a(d,7)``. The coordinate of point ``i`` in dimension ``d`` is
``x(i,d) = -a(d,j(i,d))`` when ``s(i,d)`` is 1 and ``+a(d,j(i,d))``
otherwise. Magnitudes and received components are in the same units.

For a received symbol ``y`` the demapper works on products and energies cut
to a coarser scale, and computes:

- the cut products ``P(d,j) = sgn(y_d) * floor(|y_d| * a(d,j) / 32)``, where
  ``sgn(y_d)`` is -1 for a negative ``y_d`` and +1 otherwise. The exact
  magnitude ``|y_d| * a(d,j)`` is at most 128 * 56 = 7,168 (13 bits), and
  its five low bits are dropped, which leaves 8 bits. The cut is taken on the
  magnitude, so ``P(d,j)`` is truncated towards zero.
- the cut energies ``E_i = floor(e_i / 64)`` of the energies ``e_i = sum_d
  a(d,j(i,d))^2``. The six low bits of the 14-bit energy are dropped, which
  leaves 8 bits.
- the metrics ``m_i = E_i - sum_d c(i,d) * P(d,j(i,d))`` with ``c(i,d) = -1``
  when ``s(i,d)`` is 1 and ``+1`` otherwise, exactly from the cut values.
  Without the cuts, ``64 * m_i`` would be ``e_i - 2 * sum_d y_d * x(i,d)``,
  which orders the points as their squared distances from ``y`` do.
- for each label bit ``b``, ``D_b = 64 * (min(m_i over i with b_b = 1) -
  min(m_i over i with b_b = 0))``. The factor 64 puts ``D_b`` back on the
  scale of the squared distances, so the output shift below keeps its
  meaning. ``|D_b|`` is at most 64 * 1,988 = 127,232.

In the soft build, LLR ``b`` of the symbol is computed from ``D_b`` and the
output shift ``sh`` (0 to 15). The magnitude ``|D_b|`` is rounded to the
nearest multiple of ``2^sh``, halves upwards, and divided by it:
``r = floor((|D_b| + h) / 2^sh)`` with ``h = 2^(sh-1)`` for ``sh > 0`` and
``h = 0`` for ``sh = 0``. When ``r`` exceeds 31 it is set to 31 and the LLR
counts as saturated. The LLR is ``r`` for ``D_b >= 0`` and ``-r`` otherwise,
so the LLRs lie in -31 to +31, positive for bit 0, and a zero LLR is never
negative. Note that ``D_b`` is a multiple of 64, so for ``sh`` of 6 or less
the rounding adds nothing and ``r = |D_b| / 2^sh``.

In the hard build, hard bit ``b`` of the symbol is label bit ``b`` of the
point with the smallest metric ``m_i``, cut as above. When several points
share the smallest metric, the lowest label wins. The hard build has no
output shift in use and never saturates.

The products and energies need no multiplier, because every magnitude has at
most three one bits (see Demapper registers).

LLR stream
~~~~~~~~~~

The LLRs of a group leave as three frames of 128 beats in the input frame
format of ``mgw_top``. Frame ``f`` (0 to 2) of a group is the group's LLRs
``65,536f`` to ``65,536f + 65,535``, and its beat ``k`` carries LLRs
``65,536f + 512k`` to ``65,536f + 512k + 511`` in order, LLR ``n`` of the
beat at ``tdata[6n+5:6n]`` (soft) or ``tdata[n]`` (hard). Beat 0 of a frame
has ``tuser[0]`` high and beat 127 has ``tlast`` high. Frames 1 and 2 start
inside symbols of group beats 85 and 170, so the input beat that completes a
frame's first LLR beat is group beat 0, 86 or 171.

DM_CTRL bit 4 selects the staircase framing instead. The field is a
shadow register like the table. A commit applies it at the next group start,
and the group that applies it uses it from its first LLR beat. In the
staircase framing each group's 384 LLR beats leave as 12 blocks of 32 beats.
Block ``b`` (0 to 11) of a group carries the group's LLRs ``16,384b`` to
``16,384b + 16,383`` in the same beat order, with ``tuser[0]`` high on its
beat 0 and ``tlast`` high on its beat 31. The group's first beat is always
beat 0 of a block, so a system commit reaches the decoder at block 0 of the
group that applied it. You should set DM_CTRL bit 4 in the system commit
that sets the decoder's staircase mode (CTRL bit 3), so that the new framing
and the decoder's new mode start at the same group. The decoder then drops
frames and blocks until it is empty, as `Modes`_ describes.

Every symbol of a demapped group leaves exactly once and in order.
``m_axis_llr`` follows AXI4-Stream rules, and backpressure on it stalls the
demapper and then ``s_axis_sym``. ``mgw_top`` never applies backpressure
outside its datapath reset.

Demapper timing
~~~~~~~~~~~~~~~

Internally the demapper demaps 96 symbols a cycle. It cuts each group into
341 words of 96 symbols and one of 32, and restarts the cut at every group
start, so that no word holds symbols of two groups. Its LLR output carries at
most 512 LLRs a cycle, so it takes at most two symbol beats in three cycles
on average. Backpressure on ``m_axis_llr`` stops the word pipeline as a
whole. Every accepted beat enters the input buffer of four beats from the
input register in the next cycle, so ``s_axis_sym_tready`` is high only
while the buffer has room for that beat and the one before it.
``s_axis_sym_tready`` comes from a register, and the other ports of
``s_axis_sym`` reach only registers.

With ``m_axis_llr_tready`` high:

- When symbol beats are offered at the line rate, 49 beats in 80 cycles
  with a beat in cycle ``t`` exactly when ``floor(49(t+1)/80) >
  floor(49t/80)``, or with any of those beats left out, ``s_axis_sym_tready``
  never falls and every group is demapped.
- When a beat is offered in every cycle, the demapper accepts 256 beats in
  every 384 cycles on average and loses nothing.
- Under the input patterns of the first case, a frame's first LLR beat is
  valid on ``m_axis_llr`` exactly ``LAT_DM`` cycles after the input beat
  that completes it was accepted. ``LAT_DM`` is the same for frames 0, 1
  and 2 of every group and is at most 16.

.. list-table::
   :header-rows: 1

   * - Build
     - ``LAT_DM``
     - ``D``
     - Measured by
   * - Soft
     - 15 cycles
     - 12 cycles
     - ``make top TEST=dm_line_rate SEED=937``
   * - Hard
     - 13 cycles
     - 10 cycles
     - ``make top TEST=dm_line_rate SEED=938 VARIANT=hard``

``LAT_DM`` is the symbol unit's pipeline (9 stages in the soft build, 7 in
the hard build) plus six cycles: the input register, the input buffer, the
word register in front of the units, one cycle in the output gearbox, the
output register, and one cycle by which a frame's first word waits when its
last symbols came in the beat accepted just before. That wait makes the
latency independent of the gaps in the input.

Every LLR beat leaves in a cycle that follows from the cycles in which the
symbol beats were accepted, for any input pattern, as long as
``m_axis_llr_tready`` is high. A quarter is 32 symbols, and quarter ``q``
of a group lies in its beat ``floor(q/4)``. Word ``j`` (0 to 340) of a group
holds quarters ``3j`` to ``3j + 2``, and word 341 holds quarter 1023. LLR
beat ``n`` of a group (0 to 383, beat ``n - 128f`` of frame ``f``) is
complete with word ``u(n) = floor((8n + 7)/9)``. The first beats of frames
0, 1 and 2 complete with words 0, 114 and 228 (group beats 0, 86 and 171),
and their last beats with words 113, 227 and 341 (group beats 85, 170 and
255).

The words pass the symbol units in order, and the units stand still in
some cycles, called holds. If the beat that holds the last quarter of word
``j`` was accepted in cycle ``a(j)``, the word is taken into the word
register at the end of cycle ``w(j)``, the first cycle that is not a hold
and is not earlier than

``max(a(j) + 2 + h(j), w' + 1)``

where ``h(j)`` is 1 for words 0, 114 and 228 and 0 for every other word, and
``w'`` is the cycle in which the word before it was taken, of the same group
or an earlier one. The word then moves one stage at the end of every cycle
that is not a hold, and enters the output buffer at the end of cycle
``e(j)``, the ``(P + 1)``-th cycle after ``w(j)`` that is not a hold, where
``P = D - 3`` is the symbol unit's pipeline (``D`` is given in the table
above). LLR beat ``n`` is first valid on ``m_axis_llr`` in cycle

``v(n) = max(e(u(n)) + 2, v' + 1)``

where ``v'`` is the cycle in which the LLR beat before it was first valid, of
the same group or an earlier one. Without holds ``v(n)`` is
``max(w(u(n)) + D, v' + 1)``.

A hold comes from the output buffer, which takes a word only while it has
room for it. A cycle ``t`` is a hold when word ``8m`` of a group (``m`` from
0 to 42) would enter the output buffer in it (``t = e(8m)`` by the rule
above) and LLR beat ``9m - 3`` is not yet valid (``v(9m - 3) > t``). For
``m = 0`` that beat is the third-last LLR beat before the group that was
not discarded. The word then enters in cycle ``t + 1``, which is
``v(9m - 3)``, and every word behind it waits one cycle with it. A hold is
never followed by another. Holds occur when the words come faster than the
output sends beats, for example when a symbol beat is offered in every
cycle, and they can delay a beat that is due after an input gap.

Under backpressure on ``m_axis_llr`` the beats leave later than these rules
give. The rules apply again, with no earlier word, beat or hold, to the
symbol beats accepted after a cycle in which no symbol beat was accepted
and by the end of which every LLR beat completed by the accepted symbol
beats has been taken.

At a resynchronisation whose marked beat is accepted in cycle ``c``, the LLR
beats of the cut group with ``v(n) <= c + 1`` leave and the rest of the
group is discarded. Beats of earlier groups leave as if there had been no
cut. The words and beats of the new group follow the rules above, with
``w'`` and ``v'`` taken from the words and beats that were not discarded.
The words of the cut group cause no hold from cycle ``c + 1`` on. At the
line rate, a cut after the first ten beats of a group discards 11 to 13
LLR beats whose symbols had all been accepted.

Demapper resets
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Reset
     - While asserted
     - After release
   * - ``rst_n``
     - ``s_axis_sym_tready`` and ``m_axis_llr_tvalid`` are low, and every
       symbol and LLR held is discarded. APB accesses keep working and the
       table, a pending commit and the counters are kept. A beat accepted
       in the cycle before the edge that first samples ``rst_n`` low still
       starts its group, which is counted and applies a pending commit.
     - Beats are discarded until the first marked beat, which starts a group.
       A marked beat in the first cycle after release is accepted and starts
       a group.
   * - ``presetn``
     - Registers, the table-valid flag, a pending commit and the counters
       return to their reset values. The datapath keeps the table of the
       group in flight and demaps that group to its end.
     - The next group start finds no valid table, and its group is
       discarded and counted, until a commit is applied.

The stream flags follow ``rst_n`` with the timing given under Clocks and
resets, and ``pready`` follows ``presetn`` in the same way. Events that
happen while ``presetn`` is low are not counted.

Table and commit
~~~~~~~~~~~~~~~~

Software writes the table, the magnitudes and the output shift to shadow
registers and then writes COMMIT. The commit stays pending until the next
group start, marked or flywheel, which applies the shadow registers as they
stand in that cycle and clears the pending bit. A commit pending while the
stream stops is applied at the first group start after it resumes. The
table-valid flag is set when a commit is applied and cleared only by
``presetn``.

The energies are computed from the applied table. The datapath copies the
applied table at each group start and uses its copy for the whole group, so
a commit or ``presetn`` in mid-group never changes an LLR of the group in
flight, and a commit costs no throughput.

A system commit (COMMIT bit 1) is a commit that also pulses ``dec_commit``
for one cycle when it is applied. In ``mgw_rx`` that pulse acts as a write
of 1 to the decoder's COMMIT register, and the decoder applies it at the next
start of frame it accepts, which is frame 0 of the group that applied the
demapper's commit. A system commit with no group start before the next
commit write is merged with it: the commit applied then pulses
``dec_commit`` if either write asked for it.

Demapper registers
~~~~~~~~~~~~~~~~~~

The window follows the decoder's register conventions (32-bit registers at
byte addresses, ``pstrb`` byte lanes, access-phase ``prdata`` and
``pslverr``, ``pslverr`` for an unmapped address, writes to read-only
registers ignored). Reads of table, magnitude and shift registers return the
shadow values.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - DM_ID
     - RO
     - 0x4D47444D
     - Block identifier
   * - 0x004
     - DM_BUILD
     - RO
     - 0x00020000 (soft), 0x00020001 (hard)
     - [0] hard build, [31:16] version
   * - 0x008
     - DM_CTRL
     - RW
     - 0
     - [3:0] output shift ``sh``, [4] staircase framing
   * - 0x00C
     - DM_COMMIT
     - W, R
     - 0
     - Write [0] = 1 to request a commit, [1] = 1 to request a system commit
       (bit 0 is then not needed). Reads return [0] commit pending, [1] the
       pending commit is a system commit, [2] table valid.
   * - 0x010
     - DM_IRQ_STATUS
     - RW1C
     - 0
     - [0] resynchronisation, [1] group discarded, [2] LLR saturated,
       [3] counter saturated, [4] commit applied
   * - 0x014
     - DM_IRQ_ENABLE
     - RW
     - 0
     - Same bits as DM_IRQ_STATUS
   * - 0x018
     - DM_SNAPSHOT
     - W
     - 0
     - Write [0] = 1 to copy every counter into its snapshot register. Reads
       return 0.
   * - 0x020 + 8i
     - DM_CNT_LO(i)
     - RO
     - 0
     - Snapshot of counter ``i``, bits 31:0
   * - 0x024 + 8i
     - DM_CNT_HI(i)
     - RO
     - 0
     - Snapshot of counter ``i``, bits 47:32 in [15:0]
   * - 0x040 + 8d + 4h
     - DM_MAG(d,h)
     - RW
     - 0
     - Magnitudes ``a(d,4h)`` to ``a(d,4h+3)`` of dimension ``d`` (0 XI,
       1 XQ, 2 YI, 3 YQ) in [5:0], [13:8], [21:16] and [29:24]
   * - 0x100 + 4i
     - DM_POINT(i)
     - RW
     - 0
     - Entry ``i`` (0 to 63): for dimension ``d``, index ``j(i,d)`` in
       [4d+2:4d] and sign ``s(i,d)`` in [4d+3]

A magnitude keeps only its three most significant one bits when written, as
the decoder's scale and weights do (a write of 0x3F reads back as 0x38).

Counter ``i`` runs from 0 to 3, so the snapshot registers end at 0x03C.
The counters are 48 bits wide and saturate at ``2^48 - 1`` like the
decoder's.

.. list-table::
   :header-rows: 1

   * - ``i``
     - Name
     - Counts
   * - 0
     - GROUPS
     - Group starts whose group is demapped
   * - 1
     - RESYNCS
     - Resynchronisations
   * - 2
     - DISCARDED
     - Group starts whose group is discarded for want of a valid table
   * - 3
     - SAT_LLRS
     - Saturated LLRs, counted as their symbols are demapped

SAT_LLRS counts the LLRs of every demapped symbol. When a resynchronisation
cuts a group, its LLRs that are discarded may or may not have been counted.

Interrupt bits 0 to 2 and 4 are set by the event of the same name, bit 2 by
any saturated LLR that SAT_LLRS counts, and bit 3 when a counter first
reaches ``2^48 - 1``. ``irq`` is high while any bit is set in both
DM_IRQ_STATUS and DM_IRQ_ENABLE.

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - DM_COMMIT write and a group start
     - The group takes the table in place before the write. The commit stays
       pending for the next group start.
   * - Shadow write and a group start that applies a pending commit
     - The group gets the shadow value from before the write. The write
       lands in the shadow register.
   * - DM_SNAPSHOT write and a counter event
     - The snapshot holds the value from before the event.
   * - DM_IRQ_STATUS write of 1 and a new event of the same bit
     - The bit stays set.
   * - Marked beat at the flywheel position
     - A normal group start, not a resynchronisation.
   * - Marked beat in the first cycle after ``rst_n`` is released
     - Accepted, and its group starts in the next cycle.
   * - Group start at the edge that first samples ``presetn`` low
     - The group is demapped with the table applied before that edge. A
       commit still pending at that edge is cleared, not applied, so with
       no table applied before it the group is discarded. It is not counted.
   * - Group start while ``presetn`` is low, after that edge
     - No valid table, so the group is discarded. It is not counted.

System top
~~~~~~~~~~

``mgw_rx`` contains ``mgw_demap`` and ``mgw_top`` with the same ``HARD``
parameter. The demapper's ``m_axis_llr`` drives the decoder's
``s_axis_llr``, the decoder's encoder ports and ``m_axis_info`` are the
top's, and the two interrupts are ORed onto ``irq``. Its ports are those of
``mgw_top`` without ``s_axis_llr`` and with ``s_axis_sym`` of ``mgw_demap``,
and ``paddr`` is 13 bits wide.

.. list-table::
   :header-rows: 1

   * - ``paddr``
     - Window
   * - 0x0000 to 0x0FFF
     - Decoder registers, at the offsets of ``mgw_top``
   * - 0x1000 to 0x1FFF
     - Demapper registers, at the offsets above

``mgw_top`` has an input ``cfg_commit``. A one-cycle pulse on it acts as a
write of 1 to its COMMIT register, with the same collision rules. In
``mgw_rx`` it is driven by ``dec_commit``, and elsewhere it is tied low. A
system commit therefore changes the table at a group start and the decoder's
configuration at frame 0 of the same group, so every frame is decoded with a
table and a decoder configuration from the same commit.

A system commit that changes the decoder's mode reaches ``mgw_top`` at
frame 0 of a group. From there the decoder drops every frame at its start
of frame (DROP_SOF) until it is empty, as in `Modes`_. The drain need not end
at a group boundary, so the first frame of the new mode can be any frame of
a group, and with egress stalled any number of frames is dropped. At two
thirds of the symbol line rate (49 beats of ``s_axis_sym`` in every 120
cycles) the six-iteration mode drops no frame.

In the staircase mode the demapper cuts each group into 12 blocks (DM_CTRL
bit 4), and a system commit that sets both DM_CTRL bit 4 and CTRL bit 3
changes the framing and the decoder's mode at block 0 of the same group. The
blocks of a group arrive at most ``P`` cycles apart at the symbol line rate,
so a chain runs on across groups. At the line rate (49 beats in every 80
cycles) the decoder takes every block and ``s_axis_sym_tready`` never falls.
