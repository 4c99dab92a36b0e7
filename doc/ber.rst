Error-rate performance
======================

The post-FEC bit error rate of the decoder is measured with the bit-exact C reference model in ``dv/model``. Every frame is a random 239 x 239 information array, product-encoded, sent over the channel and decoded once by each decoder under test. Only the 57,121 information bits are counted. The result of interest is the Eb/N0 at which the post-FEC BER falls to 1e-4, found by linear interpolation of log10(BER) between the two sweep points around it.

Up to five decoders see the same channel output for every frame:

.. list-table::
   :header-rows: 1

   * - Decoder
     - Description
   * - model
     - The bit-exact model of the block: 6-bit input LLRs, ingress scaling to the 4-bit stored value, and SABM-SR with the register settings under test.
   * - float
     - SABM-SR on unquantized channel LLRs with the same iterations, window, thresholds, weight schedule and early-stop rule. Weights and thresholds are converted to LLR units by multiplying them by 16 / (2 x scale).
   * - iBDD
     - Plain iterative bounded-distance decoding of the hard decisions, with the same number of iterations and early stop.
   * - genie iBDD
     - iBDD in which a genie rejects every decode that would leave a codeword other than the transmitted one (miscorrection-free iBDD).
   * - model N=4
     - The bit-exact model in the four-iteration mode with the settings of iterations 1 to 4. It runs by default only when the model runs in the six-iteration mode.

The float, iBDD, genie iBDD and model N=4 results are baselines. They are printed for comparison and are not pass criteria. The requirement is that the model loses at most 0.2 dB against the float decoder at a post-FEC BER of 1e-4 on binary-input AWGN, over 500 frames per point.

Channel
-------

The information bits and the noise come from xoshiro256** seeded through splitmix64, with Gaussian samples from the Box-Muller transform. Frame i of a run uses seed i + 1 by default. The information bits are drawn before the noise, so the same seed gives the same frame at every Eb/N0. The code rate 239²/256² is included in the noise variance.

.. list-table::
   :header-rows: 1

   * - Channel
     - Mapping
     - LLR
   * - BI-AWGN (``--kind 0``)
     - bit 0 to +1, bit 1 to -1
     - 2y/σ²
   * - PM-16QAM (``--kind 1``)
     - four bits per 2D symbol, Gray-labelled 4-PAM per quadrature (00 to +3, 01 to +1, 11 to -1, 10 to -3)
     - max-log

The LLRs are quantized to 6-bit two's complement with a fixed gain of 2 LSB per LLR unit, rounded to nearest and saturated to -32..31. At the operating point of the code (about 4.4 dB on BI-AWGN) the mean channel LLR is about 10, so the 6-bit input saturates at 1.5 times that mean. The ingress scale register then sets the LLR value of one stored magnitude step as 8 / scale LLR units.

Running the measurement
-----------------------

Build the program and run it from the repository root:

.. code-block:: sh

   make -C dv/model ber
   build/model/ber --defs rtl/mgw_defs.vh

``make ber BUILD_DIR=<folder> JOBS=<n> BER_ARGS="<options>"`` does the same with the program built in ``<folder>/model``. ``--defs`` reads the register reset values (``MGW_RST_*``) from the header, and any later option overrides them. The program forks one worker per job, prints one line per Eb/N0 point as the point finishes, and ends with the crossing of each decoder, the gain of six over four iterations when both models ran, the gap between the model and the float decoder, and its wall time. It exits with status 1 when the gap is over 0.2 dB or cannot be measured because a crossing lies outside the sweep. Each result cell holds the BER, the number of frames with an information-bit error and the mean number of half-iterations run. A decoder is dropped from later points once its BER falls below 1e-6.

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Meaning
   * - ``--frames N``
     - 500
     - frames per point
   * - ``--jobs N``
     - 6
     - worker processes
   * - ``--snr A:B:S``
     - 4.30:5.20:0.05
     - Eb/N0 sweep in dB
   * - ``--kind K``
     - 0
     - 0 for BI-AWGN, 1 for PM-16QAM
   * - ``--seed N``
     - 1
     - seed of the first frame
   * - ``--decoders LIST``
     - all but ``four`` in the four-iteration mode, all five in the six-iteration mode
     - any of ``model``, ``float``, ``ibdd``, ``genie``, ``four``
   * - ``--mode M``
     - 4
     - 4 for the four-iteration mode, 6 for the six-iteration mode
   * - ``--iters N``
     - header value, or 6 with ``--mode 6``
     - iterations, 1 to 4 or 1 to 6 by the mode
   * - ``--window``, ``--es``, ``--scale``, ``--weights W1,...,W6``, ``--thresh T1,...,T6``
     - header values
     - register settings, with scale and weights reduced to their three most significant one bits. A list may stop after four values, which leaves w5, w6 or T5, T6 at the header values.

Choice of the default settings
------------------------------

The defaults were found by a coordinate search with ``dv/scripts/tune_defaults.py``. It runs the model alone on 200 frames at 4.40, 4.45 and 4.50 dB and scores a setting by the mean of log10(BER) over the three points. Its frames start at seed 100001, so they are independent of the 500 frames of the measurement below. The search keeps four iterations and early stop enabled. It starts from weights 4, 6, 8, 12, thresholds 6, 8, 10, 12, window 2 and scale 0x04, and varies one setting at a time: the scale, the window, each weight and each threshold. A change is kept when it lowers the score by more than 0.01. The search runs two rounds. The first tries three values either side of the current one and the second one value either side. The second round changed only w4 (from 9 to 8), by a score difference within the spread between neighbouring settings, so a third round was not run.

.. list-table::
   :header-rows: 1

   * - Register
     - Start
     - Chosen
   * - iterations
     - 4
     - 4
   * - window l
     - 2
     - 4
   * - early stop
     - 1
     - 1
   * - scale
     - 0x04
     - 0x07
   * - w1, w2, w3, w4
     - 4, 6, 8, 12
     - 5, 5, 6, 8
   * - T1, T2, T3, T4
     - 6, 8, 10, 12
     - 6, 7, 11, 13

With scale 0x07 one stored step is 8/7 LLR units, and the largest stored magnitude 7 stands for an LLR of about 8. The search favours weights below that largest magnitude, so a strong channel value can overturn the previous decision, and a veto in all four iterations.

Measured results
----------------

The figures below were measured with the chosen settings, 500 frames per point and steps of 0.05 dB. The BI-AWGN run took 69 s of wall time with six jobs on a shared 8-core machine.

.. list-table:: Eb/N0 at post-FEC BER 1e-4
   :header-rows: 1

   * - Decoder
     - BI-AWGN (dB)
     - PM-16QAM (dB)
   * - model
     - 4.430
     - 7.997
   * - float
     - 4.403
     - 7.975
   * - iBDD
     - 5.051
     - 8.663
   * - genie iBDD
     - 4.835
     - 8.452
   * - gap of the model to float
     - 0.027
     - 0.022

The model meets the 0.2 dB target with a margin of 0.17 dB. It gains 0.62 dB over plain iBDD and 0.41 dB over genie iBDD on BI-AWGN. With the start settings of the table above the model crossed 1e-4 at 4.538 dB and the float decoder at 4.489 dB (gap 0.049 dB), so the chosen settings gain about 0.11 dB.

Near the crossing nearly every frame runs all eight half-iterations. The early stop needs two consecutive half-iterations without a failure and without any change, and a weight below the largest stored magnitude lets a disagreeing channel value change a bit in every half-iteration. Early stop therefore saves power mainly above the waterfall.

Six-iteration mode
------------------

In the six-iteration mode the decoder runs up to 12 half-iterations, and iterations 5 and 6 take their own weights w5, w6 and thresholds T5, T6. Every decoder of the program follows the same schedule: the float decoder uses the six weights and thresholds, and iBDD and genie iBDD run six iterations. The requirement is the same as in the four-iteration mode, a loss of at most 0.2 dB of the model against the float decoder at a post-FEC BER of 1e-4 on BI-AWGN, over 500 frames per point. The four-iteration model is decoded on the same frames as a baseline, so the gain of the two extra iterations is measured directly.

Settings of iterations 5 and 6
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run the search with ``dv/scripts/tune_defaults.py --mode 6 --frames 400 --jobs 3 --rising``. It keeps the scale, the window and the settings of iterations 1 to 4 at their reset values and scores a setting by the mean of log10(BER) of the model at 4.30, 4.35 and 4.40 dB over 400 frames from seed 100001, with the acceptance rule of the four-iteration search. It first varies w5 and w6 at window 4, and then T5 and T6 at window 6, because a threshold is used only by the veto and the veto reaches iteration 5 only with a window of 5 or more. With the default window of 4, T5 and T6 have no effect.

``--rising`` keeps the schedule w4 <= w5 <= w6. A weight below that of an earlier half blocks the early stop at that half (see the specification), so a falling schedule costs power even where it decodes as well. Without ``--rising`` the search ends at w5 = w6 = 6, which scores 0.14 lower (better) than 8, 8, less than 0.01 dB on this waterfall, but runs a mean of 11.95 half-iterations at the search points against 10.38, because the early stop is then closed at halves 7 and 8, and a weight of 6, below the largest stored magnitude 7, lets a disagreeing channel value change a bit in every later half. With ``--rising`` no change from w5 = w6 = 8 is kept. At 9, 10 and 11, w6 scores within 0.01 of 8, and w5 = w6 = 10 or 12, run on the same frames, score 0.04 and 0.06 worse.

.. list-table:: Search scores (mean log10 BER, lower is better)
   :header-rows: 1

   * - Window
     - w5, w6
     - T5, T6
     - Score
     - Mean halves
   * - 4
     - 8, 8
     - any
     - -3.858
     - 10.38
   * - 4
     - 6, 6
     - any
     - -3.997
     - 11.95
   * - 5
     - 8, 8
     - 12, 13
     - -4.173
     - 10.37
   * - 6
     - 8, 8
     - 13, 13
     - -4.327
     - 10.37
   * - 6
     - 8, 8
     - 12, 13
     - -4.355
     - 10.37

T5 = 12 is kept by a margin of 0.028, which is close to the spread between neighbouring settings. On 400 independent frames (seed 200001) at window 6, T5, T6 = 12, 13 scored -3.939 and 13, 13 scored -3.925, so the direction holds, and window 4 scored -3.585. The chosen settings are w5 = 8, w6 = 8, T5 = 12 and T6 = 13. A window of 6 gains about 0.02 dB in the six-iteration mode (see below), so software that selects the mode should also write the window as 6. The reset window stays 4, the largest value of the four-iteration mode in which the block resets.

Running the measurement
~~~~~~~~~~~~~~~~~~~~~~~

The curves below were measured as in the four-iteration mode, on the same frames (seed 1 onwards), 500 frames per point, steps of 0.05 dB and the default sweep of 4.30 to 5.20 dB. The weights come from the header and T5 = 12 is given on the command line:

.. code-block:: sh

   make ber BUILD_DIR=<folder> JOBS=3 BER_ARGS="--mode 6 --thresh 6,7,11,13,12,13"

The header has since taken T5 = 12 as its reset value, so ``BER_ARGS="--mode 6"`` alone now gives the same settings. Add ``--window 6`` for the run with the veto in every iteration, and ``--kind 1 --snr 7.70:8.80:0.05`` for PM-16QAM. Each run took 41 to 65 s of wall time with three jobs.

Measured results
~~~~~~~~~~~~~~~~

.. list-table:: BI-AWGN, window 4: post-FEC BER, frames with an error and mean half-iterations
   :header-rows: 1

   * - Eb/N0 (dB)
     - model
     - float
     - iBDD
     - genie iBDD
     - model N=4
   * - 4.30
     - 1.41e-03, 194, 11.45
     - 4.29e-04, 98, 11.49
     - 1.48e-02, 500, 12.00
     - 1.05e-02, 500, 12.00
     - 2.92e-03, 477, 8.00
   * - 4.35
     - 1.88e-04, 51, 10.51
     - 3.77e-05, 17, 10.93
     - 1.39e-02, 500, 12.00
     - 9.51e-03, 500, 12.00
     - 1.14e-03, 391, 8.00
   * - 4.40
     - 9.77e-06, 6, 9.50
     - 2.10e-07, 1, 10.47
     - 1.29e-02, 500, 12.00
     - 8.43e-03, 500, 12.00
     - 3.18e-04, 219, 8.00
   * - 4.45
     - 1.75e-07, 1, 8.63
     - dropped
     - 1.19e-02, 500, 12.00
     - 7.21e-03, 500, 12.00
     - 4.72e-05, 73, 8.00
   * - 4.50
     - dropped
     -
     - 1.09e-02, 500, 12.00
     - 5.78e-03, 500, 12.00
     - 2.66e-06, 12, 7.99
   * - 4.55
     -
     -
     - 9.80e-03, 500, 12.00
     - 4.18e-03, 496, 12.00
     - 1.40e-07, 1, 7.98
   * - 4.60
     -
     -
     - 8.70e-03, 500, 12.00
     - 2.51e-03, 459, 11.99
     - dropped
   * - 4.65
     -
     -
     - 7.51e-03, 500, 12.00
     - 1.15e-03, 344, 11.88
     -
   * - 4.70
     -
     -
     - 6.24e-03, 500, 12.00
     - 3.98e-04, 195, 11.54
     -
   * - 4.75
     -
     -
     - 4.81e-03, 498, 12.00
     - 7.22e-05, 69, 10.80
     -
   * - 4.80
     -
     -
     - 3.24e-03, 471, 11.97
     - 7.77e-06, 16, 9.87
     -
   * - 4.85
     -
     -
     - 1.83e-03, 396, 11.85
     - 1.75e-07, 1, 8.98
     -
   * - 4.90
     -
     -
     - 7.99e-04, 263, 11.46
     - dropped
     -
   * - 4.95
     -
     -
     - 2.73e-04, 132, 10.66
     -
     -
   * - 5.00
     -
     -
     - 5.97e-05, 50, 9.68
     -
     -
   * - 5.05
     -
     -
     - 8.44e-06, 9, 8.74
     -
     -
   * - 5.10
     -
     -
     - 0.00e+00, 0, 7.85
     -
     -

A decoder is dropped from the points after the one at which its BER falls below 1e-6, so its later cells are empty.

.. list-table:: Eb/N0 at post-FEC BER 1e-4, six-iteration mode
   :header-rows: 1

   * - Decoder
     - BI-AWGN, window 4 (dB)
     - BI-AWGN, window 6 (dB)
     - PM-16QAM, window 4 (dB)
   * - model
     - 4.361
     - 4.343
     - 7.923
   * - float
     - 4.330
     - 4.313
     - 7.891
   * - iBDD
     - 4.983
     - 4.983
     - 8.591
   * - genie iBDD
     - 4.740
     - 4.740
     - 8.351
   * - model N=4
     - 4.430
     - 4.430
     - 7.997
   * - gap of the model to float
     - 0.031
     - 0.031
     - 0.032
   * - gain of six over four iterations
     - 0.070
     - 0.087
     - 0.074

The six-iteration model loses 0.031 dB against the float decoder with the same schedule on BI-AWGN and meets the 0.2 dB target with a margin of 0.17 dB. Two more iterations gain 0.070 dB over the four-iteration model at window 4 and 0.087 dB at window 6. The model N=4 crossings equal those of the four-iteration measurement above, because the frames and settings are the same. With six iterations plain iBDD gains 0.07 dB and genie iBDD 0.10 dB over their four-iteration crossings, and the model stays 0.62 dB ahead of plain iBDD and 0.38 dB ahead of genie iBDD.

At the crossing the six-iteration model runs about 10.5 of its 12 half-iterations on average, because the rising weight schedule leaves the early stop open in every half.

Staircase mode
--------------

In the staircase mode the program decodes long chains of 128 x 128 blocks instead of separate frames. Each chain carries random information, is encoded from B\ :sub:`-1` = 0 by the model's staircase encoder and is sent over the channel of the product modes at the rate 111/128. Every decoder below sees the same channel output:

.. list-table::
   :header-rows: 1

   * - Decoder
     - Description
   * - model
     - The bit-exact staircase model. The chain's blocks are quantized as in the product modes, pushed one at a time with the register settings under test, and the chain is ended with the flush.
   * - float
     - SABM-SR on unquantized LLRs on the same schedule. Pair p is decoded at steps p, p+2, p+4 and p+5 with w\ :sub:`d`, T\ :sub:`d` and the veto while d <= l, and weights and thresholds are converted to LLR units as in the product modes.
   * - iBDD
     - Iterative bounded-distance decoding of the hard decisions on the same schedule.
   * - genie iBDD
     - iBDD on the same schedule in which a genie rejects every miscorrection.
   * - product model
     - The bit-exact model in the four-iteration mode with the same registers, on the 500 product frames of the four-iteration measurement. Its crossing is the product code's threshold on the same channel.

The requirement is that the model loses at most 0.2 dB against the float decoder at a post-FEC BER of 1e-4 on BI-AWGN, with 2,000 blocks (the information bits of about 500 frames) per point. The other decoders are baselines.

Only the information bits of a block (columns 0 to 110) are counted. The first block of a chain lies only in pair 1 and the last block e only in pair e, so each is protected by a single component code. These blocks still had 30 to 100 errors each at 4.70 dB (float) and at 5.20 dB (genie iBDD), and blocks 1 and e-1 took a few errors from them. With only the end blocks left out, every curve flattened near 1e-6. The program therefore leaves the first two and the last two blocks of every chain out of the count and prints the BER of these edge blocks at the first point at or past each crossing. With chains of 250 blocks, 1,968 of the 2,000 blocks of a point are counted.

Chain c of a run uses the ``--seed`` value plus c as its seed (seeds 1 to 8 by default). Its information bits are drawn before the noise, so every Eb/N0 point sees the same chains.

Running the measurement
~~~~~~~~~~~~~~~~~~~~~~~

Add ``--staircase`` to the program's options:

.. code-block:: sh

   make ber BUILD_DIR=<folder> JOBS=2 BER_ARGS="--staircase"
   make ber BUILD_DIR=<folder> JOBS=2 BER_ARGS="--staircase --kind 1 --snr 7.80:8.90:0.05"

The first line measures BI-AWGN and the second PM-16QAM. The program prints one line per point with the BER and the blocks (frames for the product model) with an information-bit error for each decoder, and the elapsed time. It ends with the crossings, the gain of the staircase model over the product model and the gap between the model and the float decoder. It exits with status 1 when the gap is over 0.2 dB or cannot be measured, also when the model or the float decoder is not selected. A decoder is dropped from later points once its BER falls below 1e-6. The other options of the product modes, except ``--defs``, are refused.

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Meaning
   * - ``--blocks N``
     - 2000
     - blocks per point
   * - ``--chain N``
     - 250
     - blocks per chain, at least 5
   * - ``--frames N``
     - 500
     - product frames per point
   * - ``--jobs N``
     - 6
     - worker processes, each decoding whole chains
   * - ``--snr A:B:S``
     - 4.30:5.40:0.05
     - Eb/N0 sweep in dB
   * - ``--kind K``, ``--seed N``
     - 0, 1
     - as in the product modes
   * - ``--decoders LIST``
     - all five
     - any of ``model``, ``float``, ``ibdd``, ``genie``, ``product``
   * - ``--iters N``, ``--window L``
     - header values
     - decodes per pair (1 to 4) and window (0 to 4)
   * - ``--scale``, ``--weights W1,...,W4``, ``--thresh T1,...,T4``
     - header values
     - register settings, with scale and weights reduced to their three most significant one bits

Measured results
~~~~~~~~~~~~~~~~

The figures below were measured with the two commands above at the register reset values. Each run took about 2 minutes of wall time with two jobs at nice 10 on a shared 8-core machine (114 s for BI-AWGN and 129 s for PM-16QAM).

.. list-table:: Post-FEC BER and blocks (product model: frames) with an error on BI-AWGN
   :header-rows: 1

   * - Eb/N0 (dB)
     - model
     - float
     - iBDD
     - genie iBDD
     - product model
   * - 4.30
     - 3.22e-03, 1932
     - 2.17e-03, 1879
     - 1.53e-02, 1968
     - 1.10e-02, 1968
     - 2.92e-03, 477
   * - 4.35
     - 9.69e-04, 1534
     - 5.62e-04, 1368
     - 1.43e-02, 1968
     - 9.98e-03, 1968
     - 1.14e-03, 391
   * - 4.40
     - 1.62e-04, 685
     - 9.38e-05, 516
     - 1.33e-02, 1968
     - 8.96e-03, 1968
     - 3.18e-04, 219
   * - 4.45
     - 2.29e-05, 174
     - 1.13e-05, 131
     - 1.23e-02, 1968
     - 7.90e-03, 1968
     - 4.72e-05, 73
   * - 4.50
     - 2.61e-06, 32
     - 1.61e-06, 22
     - 1.12e-02, 1968
     - 6.75e-03, 1968
     - 2.66e-06, 12
   * - 4.55
     - 9.30e-07, 8
     - 2.15e-07, 4
     - 1.01e-02, 1968
     - 5.51e-03, 1968
     - 1.40e-07, 1
   * - 4.60
     - dropped
     - dropped
     - 8.88e-03, 1968
     - 4.23e-03, 1968
     - dropped
   * - 4.70
     -
     -
     - 6.34e-03, 1968
     - 1.66e-03, 1947
     -
   * - 4.80
     -
     -
     - 3.76e-03, 1966
     - 3.19e-04, 1261
     -
   * - 4.85
     -
     -
     - 2.43e-03, 1951
     - 1.11e-04, 696
     -
   * - 4.90
     -
     -
     - 1.37e-03, 1818
     - 2.74e-05, 302
     -
   * - 4.95
     -
     -
     - 5.98e-04, 1440
     - 7.48e-06, 101
     -
   * - 5.00
     -
     -
     - 2.00e-04, 824
     - 2.11e-06, 32
     -
   * - 5.05
     -
     -
     - 6.03e-05, 389
     - 9.66e-07, 14
     -
   * - 5.10
     -
     -
     - 1.38e-05, 143
     - dropped
     -
   * - 5.20
     -
     -
     - 3.58e-07, 7
     -
     -

The points at 4.65, 4.75 and 5.15 dB are left out of the table. The product model's cells equal the model N=4 cells of the six-iteration measurement, because the frames and the settings are the same.

.. list-table:: Eb/N0 at post-FEC BER 1e-4, staircase mode
   :header-rows: 1

   * - Decoder
     - BI-AWGN (dB)
     - PM-16QAM (dB)
   * - model
     - 4.412
     - 7.947
   * - float
     - 4.398
     - 7.931
   * - iBDD
     - 5.029
     - 8.621
   * - genie iBDD
     - 4.854
     - 8.435
   * - product model
     - 4.430
     - 7.997
   * - gap of the model to float
     - 0.014
     - 0.015

The model loses 0.014 dB against the float decoder on BI-AWGN and meets the 0.2 dB target with a margin of 0.19 dB. It gains 0.62 dB over staircase iBDD and 0.44 dB over genie iBDD. With the same decodes per bit (four in each of its two pairs) the staircase code crosses 1e-4 only 0.018 dB before the product code on BI-AWGN and 0.05 dB before it on PM-16QAM. The four edge blocks of a chain had a BER of 5.7e-3 (model, 4.45 dB) and 6.5e-3 (float, 4.40 dB) at the first point past the crossings, so every chain break costs about 300 bit errors near the operating point.

Register settings
~~~~~~~~~~~~~~~~~

The reset weights and thresholds were chosen for the product code. To check them in the staircase mode, the model and the float decoder were run from 4.30 to 4.60 dB with ``--decoders model,float`` and one setting changed at a time:

.. list-table:: Eb/N0 at post-FEC BER 1e-4 with other settings (BI-AWGN)
   :header-rows: 1

   * - Setting
     - model (dB)
     - float (dB)
     - gap (dB)
   * - reset values
     - 4.412
     - 4.398
     - 0.014
   * - reset values, chains from seed 1001
     - 4.414
     - 4.405
     - 0.010
   * - w 4, 6, 8, 12 and T 6, 8, 10, 12
     - 4.464
     - 4.411
     - 0.053
   * - window 2
     - 4.454
     - 4.440
     - 0.014
   * - w 8, 8, 8, 8
     - 4.420
     - 4.408
     - 0.012

The rising schedule that the product search started from loses 0.05 dB, and a veto in the first two decodes only loses 0.04 dB. Flat weights of 8 are within 0.01 dB of the reset values, which is close to the difference between the two sets of chains. The reset values therefore suit the staircase mode, and the mode needs no settings of its own. Scale, iterations and the thresholds alone were not varied.

Demapper loss
-------------

The loss of the 4D demapper is measured with ``dv/model/ber_dm.c`` in the same way as the decoder's gap above. Each frame is sent over a 4D AWGN channel and decoded along two paths that see the same received symbols. The bit-exact path demaps the quantized symbols with the demapper model and decodes the LLRs with the bit-exact decoder model at the register reset values. The float path computes max-log LLRs from the unquantized symbols and decodes them with the float SABM-SR decoder of the previous sections, with the same iterations, window, weights, thresholds and early stop. The loss is the difference between the Es/N0 values at which the two paths reach a post-FEC BER of 1e-4. The requirement is a loss of at most 0.2 dB for each of the two formats below, over 500 frames per point. Plain iBDD of the float path's hard decisions is printed as a baseline.

Formats
~~~~~~~

The model loads both formats with their output shift (``mgw_dm_load``, or ``mgw_dm_dpi_format`` from a testbench). Label bit ``b_j`` of point ``i`` is ``floor(i / 2^j) mod 2``, as in the specification. Magnitudes are in the units of the received components.

.. list-table::
   :header-rows: 1

   * - Format
     - Points
     - Magnitudes
     - Mean 4D energy
     - Minimum squared distance
     - Shift
   * - PM-8QAM (format 0)
     - Gray-labelled rectangular 8QAM in each polarization
     - 16 and 48 (XI, YI), 16 (XQ, YQ)
     - 3072
     - 1024
     - 6
   * - Ring-switched 4D-64 (format 1)
     - 64 points of constant 4D energy on two rings per polarization
     - 17 and 41 in every dimension
     - 2548
     - 1152
     - 6

PM-8QAM is the rectangular 8QAM, because its points lie exactly on the magnitude grid and it has a true Gray labelling. The star and circular 8QAM formats would need rounded coordinates and have no Gray labelling. The X polarization carries label bits ``b0`` to ``b2`` and the Y polarization ``b3`` to ``b5``. In X, bits ``b0`` and ``b1`` select the in-phase level (00 is +48, 01 is +16, 11 is -16 and 10 is -48) and ``b2`` the sign of the quadrature level 16 (1 is negative). Y uses ``b3`` to ``b5`` in the same way. Every pair of nearest points differs in exactly one label bit.

The published coordinates of 4D-64PRS were not available to the project, so the ring-switched format is the project's own. Every point has magnitude 41 in one dimension and 17 in the other three, so its 4D energy is 3 x 17² + 41² = 2548. Label bits ``b0`` to ``b3`` are the signs of XI, XQ, YI and YQ (1 is negative), and the large magnitude is placed in dimension ``b4 + 2 b5`` (0 XI, 1 XQ, 2 YI, 3 YQ). In each polarization the points lie on an inner ring of radius 24.0 and an outer ring of radius 44.4. Exactly one polarization is on the outer ring, and bit ``b5`` switches it between the two. The ratio 41/17 is close to 1 + √2, at which moving the large magnitude to another dimension costs the same squared distance as a sign change (1152 and 1156 here). Of the 96 pairs of nearest points, 64 differ in one label bit and 32 (XI with YQ, XQ with YI) in two.

The shift sets the decoder's input gain. The demapper's LLR is ``D_b / 2^sh`` and the max-log LLR is ``D_b / (2σ²)``, so the decoder sees 2σ² / 2^sh LSB per LLR unit, where σ² is the noise variance per component. The decoder's defaults were chosen for 2 LSB per LLR unit (see Channel). Both formats have σ² of about 57 at their crossing, so shift 6 gives about 1.8 LSB per LLR unit.

Channel and frames
~~~~~~~~~~~~~~~~~~

Es is the mean energy of the 64 points of the table, the sum of the four squared coordinates, and Es/N0 is given per 4D symbol. Each of the four components receives independent Gaussian noise of variance Es / (2 Es/N0). The received components are rounded to the nearest integer and clipped to -128..127, so one LSB of a received component is one unit of magnitude, and the format's magnitudes set the analogue scale. The noise of symbol ``s`` is drawn from xoshiro256** seeded from the group's seed and ``s``. A testbench gets the same symbols from ``mgw_dm_dpi_channel`` with ``snr_cdb`` in hundredths of a dB.

Three random frames, each product-encoded by the model, form a group of 32,768 symbols. As in the specification, frame ``f`` of a group is the group's bits ``65,536f`` to ``65,536f + 65,535`` in the row-major order of the frame, and label bit ``b`` of symbol ``s`` is the group's bit ``6s + b``. Group ``g`` of a run uses seed ``g + 1`` for its information bits and its noise, so every Es/N0 point sees the same frames. A point of 500 frames is 167 groups, and the last frame of the last group is not decoded. Only the 57,121 information bits of each frame are counted.

Running the measurement
~~~~~~~~~~~~~~~~~~~~~~~

Run ``make ber-dm JOBS=3`` from the repository root, with any options below in ``BER_DM_ARGS``. The program reads the register reset values from ``rtl/mgw_defs.vh``, sweeps PM-8QAM and then the ring-switched format, and prints one line per Es/N0 point as it finishes. A line holds the BER, the frames with an error and the mean number of half-iterations of each path, the share of the bit-exact path's LLRs that saturated and the elapsed time. Each format ends with the crossings and the loss. A path is dropped from later points once its BER falls below 1e-6. The program exits with status 1 when a loss is over 0.2 dB or cannot be measured because a crossing lies outside the sweep.

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Meaning
   * - ``--format F``
     - ``both``
     - 0 for PM-8QAM, 1 for the ring-switched format
   * - ``--frames N``
     - 500
     - frames per point
   * - ``--snr8 A:B``, ``--snr64 A:B``
     - 14.0:15.1, 13.1:14.3
     - Es/N0 sweep in dB of PM-8QAM and of the ring-switched format
   * - ``--step S``
     - 0.05
     - sweep step in dB
   * - ``--shift SH``
     - the format's
     - output shift of the bit-exact path
   * - ``--seed N``
     - 1
     - seed of the first group
   * - ``--decoders LIST``
     - all three
     - any of ``exact``, ``float``, ``ibdd``

Measured results
~~~~~~~~~~~~~~~~

The figures below were measured with ``make ber-dm JOBS=3`` at the default settings, 500 frames per point and steps of 0.05 dB, with the bit-exact model of the cut products and energies (see the specification). The run took 1,116 s of wall time on a shared 8-core machine.

.. list-table:: Es/N0 per 4D symbol at post-FEC BER 1e-4
   :header-rows: 1

   * - Path
     - PM-8QAM (dB)
     - Ring-switched 4D-64 (dB)
   * - bit-exact
     - 14.399
     - 13.502
   * - float
     - 14.306
     - 13.429
   * - iBDD
     - 14.983
     - 14.117
   * - loss of the bit-exact path
     - 0.093
     - 0.074

The bit-exact path meets the 0.2 dB target for both formats, with a margin of at least 0.10 dB. Before the products and energies were cut, the same measurement gave losses of 0.035 dB (PM-8QAM) and 0.028 dB (ring-switched), of which the decoder alone, fed with the float path's max-log LLRs, accounted for 0.030 dB and 0.023 dB. The cuts therefore cost about 0.06 dB (PM-8QAM) and 0.05 dB (ring-switched). The decoder-alone row and the run on independent frames were not repeated with the cut model. The ring-switched format needs 0.90 dB less Es/N0 than PM-8QAM at the same rate. The bit-exact path gains 0.58 dB (PM-8QAM) and 0.62 dB (ring-switched) over plain iBDD.

About 18% of the bit-exact path's LLRs saturate at shift 6 near the crossings. This costs nothing, because at the default scale the decoder's ingress stores every input of magnitude 15 or more as its largest stored magnitude. Other shifts were not measured.
