Receiver accuracy
=================

The receiver's accuracy is measured against a floating-point model of the
same algorithms, ``dv/py/crx_float_model.py``, which has its own channel
generator. You run it with ``make crx-accuracy`` (outside CI, about ten
minutes), and a short check of it against theory runs as ``make crx-pycheck``
(about 20 seconds). Both targets are defined in ``dv/py/crx_accuracy.mk``. The
figures below were measured by running their commands directly, before the
Makefile included that file.

Float model
-----------

The model processes the input word by word with the word delays, widths of
the sample and symbol buses and step sizes of the RTL, in floating point and
without rounding:

* a 2x2 butterfly FIR of 9 taps at two samples per symbol, its taps in units
  of CRX_TAP_ONE and its output scaled by 2^-9 as in the equalizer;
* CMA errors (radius 13,517) on the four gradient lanes, then
  decision-directed errors rotated back by the frequency and phase-search
  phases, gradients summed over windows of 8 words and applied 48 words
  later with the steps 2^(6 - m), m = 8 for CMA and 11 for DD;
* the fourth-power frequency detector over intervals of 64 words with a loop
  gain of 1/32, held while the detector sum is under a tenth of its
  magnitude sum, and the phase slope with a gain of 0.16 after the CMA
  words, each update applied one interval later;
* the 32-phase search over a quadrant with the metric capped per dimension
  at 511, a window of three words and the unwrap of at most 16 steps;
* hard decisions on the grid of L and 3L.

It differs from the RTL where the RTL's control is not needed to measure the
penalty. The switch from CMA to DD is made at a fixed word instead of by the
pilot unit's lock. The pilot lane, the polarization order and the symbol
offset of each output are found by the best agreement with the sent symbols
(the rings of the decided points, which a quarter turn does not change).
The pilots on both sides of each region of 20 data symbols then set its
quarter turn as in the pilot unit, and a region whose two pilots disagree is
erased and left out of the count. Slips are not confirmed, the frequency
increment is not limited to a 24-bit value, and no noise-variance estimate
or LLR is formed.

Channel
-------

The channel generator sends DP-16QAM with Gray labels and a PRBS pilot
(x^7 + x^6 + 1 on X, x^7 + x^3 + 1 on Y) in one lane of every 21 symbols. It
shapes each polarization with a root-raised-cosine pulse (roll-off 0.1) at two
samples per symbol and applies, in the frequency domain, a random unitary
matrix, a differential group delay between the principal states and a second
random unitary matrix. It adds white Gaussian noise for the wanted Es/N0
(data symbols only, pilots excluded), applies the matched root-raised-cosine
filter of the front end, a random sampling phase, the frequency offset and
Wiener phase noise of the combined linewidth, and quantizes to 8 bits with 16
and 48 codes for the levels L and 3L, clipping at +-127.

The reference channel has random polarization, a DGD of 30 ps, a combined
linewidth of 200 kHz and an offset of 200 MHz at 8.4 GBd. The AWGN channel
has none of these, only a random sampling phase.

Without adaptation and at a sampling phase of zero, the generator gives an
SNR of 14.06 dB at the symbol centers for an Es/N0 of 14 dB, so the noise is
calibrated to within the quantization.

Results
-------

Each point runs 12,000 words on AWGN (CMA for 4,000, BER counted over the
last 4,000) and 24,000 on the reference channel (CMA for 14,000, BER over
the last 6,000), about 600,000 and 900,000 data bits. The theory curve is
Gray 16QAM on AWGN, (3 Q(a) + 2 Q(3a) - Q(5a)) / 4 with a^2 = Es/N0 / 5,
which reaches a BER of 1e-2 at 13.90 dB.

.. list-table:: Pre-FEC BER of the float model, seed 1, by the commands of ``make crx-accuracy``
   :header-rows: 1

   * - Es/N0 (dB)
     - AWGN
     - Reference channel
     - Theory
   * - 12
     - 3.95e-2
     - not run
     - 2.81e-2
   * - 13
     - 2.20e-2
     - not run
     - 1.72e-2
   * - 14
     - 1.22e-2
     - 2.54e-2
     - 9.38e-3
   * - 15
     - 5.99e-3
     - 1.41e-2
     - 4.47e-3
   * - 16
     - 2.57e-3
     - 7.20e-3
     - 1.79e-3
   * - 17
     - not run
     - 3.75e-3
     - 5.80e-4
   * - 18
     - not run
     - 1.69e-3
     - 1.43e-4

.. list-table:: Es/N0 at a BER of 1e-2, interpolated on a log scale
   :header-rows: 1

   * - Case
     - Es/N0 (dB)
     - Penalty against theory (dB)
     - Target
   * - Float model, AWGN
     - 14.28
     - 0.37
     - 0.5 dB, met
   * - Float model, reference channel
     - 15.51
     - 1.61
     - 0.5 dB, missed
   * - Float model, reference channel, slope alone after lock
     - 14.45
     - 0.55
     - 0.5 dB, missed by 0.05 dB
   * - Fixed-point receiver (RTL)
     - not measured (one point, below)
     - not measured
     - 0.15 dB from the float model

The float model misses the plan's penalty target on the reference channel
by about 1.1 dB, and its BER flattens at high Es/N0 (1.7e-3 at 18 dB against
1.4e-4). Single impairments were taken out at 15 dB (seed 1, same run
lengths) to find the cause:

.. list-table:: Float model at Es/N0 15 dB on the reference channel
   :header-rows: 1

   * - Change
     - BER
   * - None
     - 1.41e-2
   * - No DGD
     - 1.55e-2
   * - No frequency offset
     - 1.49e-2
   * - No phase noise
     - 1.40e-2
   * - No phase noise and no offset
     - 1.41e-2
   * - Seed 2
     - 1.21e-2
   * - MU_DD 9
     - 1.37e-2
   * - MU_DD 13
     - 1.65e-2
   * - MU_CMA 10
     - 1.61e-2
   * - 48,000 words, BER over words 38,000 to 47,999
     - 1.97e-2
   * - AWGN channel (no polarization mixing)
     - 5.99e-3
   * - Frequency held at the offset (``--fixed-freq``)
     - 7.00e-3
   * - Frequency held, no phase noise
     - 6.36e-3
   * - AWGN channel, frequency held
     - 5.57e-3
   * - Detector gain 1/256 after the CMA words (``--locked-freq-gain``)
     - 7.07e-3
   * - Detector gain 0 after the CMA words, slope term alone
     - 6.99e-3

None of DGD, offset and phase noise accounts for the loss alone, and a
longer run does not reduce it. In the 48,000-word run the tap norms stayed
constant, so the taps do not drift. The frequency increment, sampled every
4,000 words, lay between 0.0218 and 0.0255 cycles per symbol around the
offset of 0.0238. An error of 0.0017 cycles per symbol turns the phase by
about 13 degrees across a word, which one phase per word cannot follow.
Holding the frequency at the true offset halves the BER at 15 dB (7.00e-3
against 1.41e-2), so the jitter of the frequency loop, with the detector gain
of 1/32 and the slope gain of 0.16 of this model, costs most of the penalty
on the reference channel. Lowering the detector gain once
the slope term runs (1/256, or 0) gives the same BER as the held frequency,
so a lower detector gain after lock removes this loss in the model. With
the slope alone after lock the float model gives 2.39e-2, 1.35e-2, 6.99e-3,
3.29e-3 and 1.38e-3 at 13 to 17 dB on the reference channel (option
``--locked-freq-gain 0``), 14.45 dB at a BER of 1e-2. The frequency unit has
since changed to steer by the slope alone in lock; the RTL has not been
measured with it. The
rest, about 0.3 dB against the AWGN channel with the frequency held, comes
with the polarization mixing, DGD and phase noise. The step sizes have not been tuned, and a run of MU_CMA 10 on AWGN at
20 dB had not converged after 3,000 words, where 8 converged in about 2,000
and 6 diverged, so the model uses 8.

The reference channel's points were run as one process each with the options
of the target.

The fixed-point curve of the receiver itself has not been measured, because
the top-level tests do not yet take the Es/N0 from the command line. Two
points exist from the top-level tests, each on its own channel:

.. list-table:: Pre-FEC BER of unerased bits after lock, fixed-point receiver
   :header-rows: 1

   * - Test, seed 1
     - Channel
     - BER
     - Theory at that Es/N0
   * - ``crx_top_acquire`` (40,000-word version)
     - 16 dB, random polarization, DGD 30 ps, 200 kHz, 230 MHz, locked at
       about word 38,500 with MU_CMA 10
     - 3.27e-3 over 221,888 bits
     - 1.79e-3
   * - ``crx_top_static`` (current)
     - 20 dB, random polarization, no DGD, linewidth or offset
     - 3.74e-5 over 133,600 bits (5 errors)
     - 2.9e-6

The first point lies about 0.7 dB from theory, which is better than the
float model on its own reference channel at 16 dB (7.20e-3), so the two
channel generators or realizations differ more than the 0.15 dB target can
show. The second rests on 5 errors. The 0.15 dB comparison is not assessed.

Tracking
--------

The option ``--rotation`` turns the polarization about a random Stokes axis
at a given rate. At 50 krad/s, 18 dB, a DGD of 30 ps, 100 kHz, no offset and
a detector gain of 0 after the CMA words (24,000 words, BER over the last
6,000), the float model gives:

.. list-table:: Float model with the polarization rotating at 50 krad/s
   :header-rows: 1

   * - Case
     - BER
   * - No rotation, MU_DD 11
     - 4.15e-4
   * - 50 krad/s, MU_DD 11
     - 3.00e-3
   * - 50 krad/s, MU_DD 9
     - 6.56e-4
   * - 50 krad/s, MU_DD 7
     - 4.39e-4

A DD step exponent of 11 cannot follow the plan's 50 krad/s, and 7 follows it
with no visible loss. The RTL tracking test has not been rerun with a
smaller MU_DD.

Check
-----

The command of ``make crx-pycheck`` runs the float model on AWGN at 16 dB for 12,000 words
and passes when the BER lies between the theory at 16.3 dB and at 15.0 dB
(the model at most 1 dB worse than theory and at most 0.3 dB better) with
at least 200 errors counted. It measured 2.57e-3 against the bounds
1.31e-3 and 4.47e-3. With the decision grid deliberately set to 30 instead
of 32 the check fails (BER 1.07e-2).
