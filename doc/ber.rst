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
