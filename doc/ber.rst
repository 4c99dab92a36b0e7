Error-rate performance
======================

The post-FEC bit error rate of the decoder is measured with the bit-exact C reference model in ``dv/model``. Every frame is a random 239 x 239 information array, product-encoded, sent over the channel and decoded once by each decoder under test. Only the 57,121 information bits are counted. The result of interest is the Eb/N0 at which the post-FEC BER falls to 1e-4, found by linear interpolation of log10(BER) between the two sweep points around it.

Four decoders see the same channel output for every frame:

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

The float, iBDD and genie iBDD results are baselines. They are printed for comparison and are not pass criteria. The requirement is that the model loses at most 0.2 dB against the float decoder at a post-FEC BER of 1e-4 on binary-input AWGN, over 500 frames per point.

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

``--defs`` reads the register reset values (``MGW_RST_*``) from the header, and any later option overrides them. The program forks one worker per job, prints one line per Eb/N0 point as the point finishes, and ends with the crossing of each decoder, the gap between the model and the float decoder, and its wall time. Each result cell holds the BER, the number of frames with an information-bit error and the mean number of half-iterations run. A decoder is dropped from later points once its BER falls below 1e-6.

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
     - all four
     - any of ``model``, ``float``, ``ibdd``, ``genie``
   * - ``--iters``, ``--window``, ``--es``, ``--scale``, ``--weights W1,W2,W3,W4``, ``--thresh T1,T2,T3,T4``
     - header values
     - register settings, with scale and weights reduced to their three most significant one bits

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
