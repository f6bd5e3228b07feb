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
   * - Float model, AWGN, RTL settings (MU_DD 7, slope alone), seeds 1 to 5
     - 14.21
     - 0.30
     - 0.5 dB, met
   * - Float model, reference channel, RTL settings, seeds 1, 2 and 5
     - 14.41
     - 0.51
     - 0.5 dB, missed by 0.01 dB
   * - Fixed-point receiver (RTL), AWGN
     - 14.23
     - 0.33
     - 0.5 dB, met
   * - Fixed-point receiver (RTL), reference channel
     - 14.35
     - 0.45
     - 0.5 dB, met

The last four rows come from ``make crx-accuracy-rtl`` (section
"Fixed-point receiver"), the others from the float model at seed 1 as
described above.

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
``--locked-freq-gain 0``), 14.45 dB at a BER of 1e-2. The frequency unit
steers by the slope alone in lock, and section "Fixed-point receiver" gives
the RTL measured with it. The
rest, about 0.3 dB against the AWGN channel with the frequency held, comes
with the polarization mixing, DGD and phase noise. The step sizes have not been tuned, and a run of MU_CMA 10 on AWGN at
20 dB had not converged after 3,000 words, where 8 converged in about 2,000
and 6 diverged, so the model uses 8.

The reference channel's points were run as one process each with the options
of the target.

Fixed-point receiver
--------------------

You measure the RTL with ``make crx-accuracy-rtl`` (outside CI, defined in
``dv/py/crx_accuracy_rtl.mk``). It runs the top-level test
``crx_top_accuracy`` once for every point and seed, four runs at a time, runs
the float model for the same points and seeds, and writes the curves to
``crx_ber_rtl.csv`` in the build folder ``crx_accuracy_rtl``. The script
``dv/py/crx_ber_rtl.py`` forms the theory in closed form, as above, and
interpolates each curve on a log scale between the two points that bracket
a BER of 1e-2.

Each test run draws its channel from the seed and acquires at an Es/N0 of
20 dB. When the first locked word leaves the receiver, the channel's noise
changes to the measured Es/N0, and after 500 more words the test counts
6,000 words, about 950,000 data bits. Every unerased data bit of an aligned
locked word is compared with the transmitted bit, and a zero LLR counts as
half an error. The test passes only if the receiver locked, kept lock to the
end, counted at least 200,000 bits, and agreed with the reference model in
every output word and register read. It prints one result line, which
begins with ``accuracy: result`` and holds the fields channel, esn0_db,
errors, bits, ber, theory, lock_word, lock_losses and mismatches as
name=value pairs. The plusargs ``+channel`` (awgn or reference),
``+esn0_cdb``, ``+acquire_cdb``, ``+settle_words``, ``+measure_words``,
``+min_bits`` and ``+rotation_krad_s`` set a run, so that, for example,
``tools/sim.sh crx_top_accuracy 1 +channel=reference +esn0_cdb=1425`` runs
one point by hand.

The testbench has its own channel generator, not the float model's. It
sends a raised-cosine pulse of roll-off 0.2 and filters the noise with the
front end's root-raised-cosine filter before the 8-bit quantization. On
AWGN the polarization is the identity, without DGD, linewidth or offset,
and the sampling phase, carrier phase and pilot lane are drawn. The
reference channel draws the polarization and the DGD axis, with a DGD of
30 ps, a combined linewidth of 200 kHz and an offset of 200 MHz. Every
register keeps its reset value (MU_CMA 8, MU_DD 7, CMA_WORDS 8192, and the
frequency loop steering by the slope alone in lock). The float model runs
with the same step and loop settings, ``--mu-dd 7 --locked-freq-gain 0``,
and the run lengths of ``make crx-accuracy``. Note that a seed draws
different channel realizations in the two generators, so the comparison is
between curves, not between runs.

The figures below were measured on the RTL of commit ffc950b by the recipe
of ``make crx-accuracy-rtl`` with its default points (13.75 to 14.75 dB in
steps of 0.25 dB on both channels, and the tracking point 14.5 dB) and seeds
1 to 5. Because the Makefile did not include the target yet, it was run as
``make -f Makefile -f dv/py/crx_accuracy_rtl.mk crx-accuracy-rtl`` with
``CRX_RTL_OPTIONS=--reuse-float``, which took the float model's points of
seeds 1 to 3 from an earlier run of the same recipe with
``CRX_RTL_OPTIONS=--no-rtl`` (the float model gives the same result for the
same seed). The BER of each point pools the errors and bits of the five
seeds. Of the 55 RTL runs 54 passed. The run of seed 2 at 13.75 dB on the
reference channel lost lock at word 13,368, and the BER of its locked words
(675,792 bits) is part of the curve.

.. list-table:: Pre-FEC BER of unerased bits, seeds 1 to 5 pooled, ``make crx-accuracy-rtl``
   :header-rows: 1

   * - Es/N0 (dB)
     - AWGN, RTL
     - AWGN, float model
     - Reference channel, RTL
     - Reference channel, float model (seeds 1, 2, 5)
     - Theory
   * - 13.75
     - 1.364e-2
     - 1.363e-2
     - 1.457e-2
     - 1.519e-2
     - 1.103e-2
   * - 14
     - 1.165e-2
     - 1.156e-2
     - 1.255e-2
     - 1.299e-2
     - 9.38e-3
   * - 14.25
     - 9.88e-3
     - 9.70e-3
     - 1.068e-2
     - 1.104e-2
     - 7.90e-3
   * - 14.5
     - 8.28e-3
     - 8.12e-3
     - 9.08e-3
     - 9.44e-3
     - 6.60e-3
   * - 14.75
     - 6.92e-3
     - 6.76e-3
     - 7.63e-3
     - 7.96e-3
     - 5.45e-3

Each RTL point counts about 4.8 million bits (33,000 to 65,000 errors), and
each float model point about 3.1 million on AWGN and 2.8 million on the
reference channel. On the reference channel the float model did not reach a
BER of 1e-2 with seeds 3 and 4 (1.7e-2 to 4.8e-2 at every point, with seed 3
worse at 14.25 dB than at 14 dB), so those two seeds are left out of its
column and of its crossing. The RTL's BER at every point of those seeds
lies within 2% of the other seeds'. The cause in the float model has not
been found.

.. list-table:: Es/N0 at a BER of 1e-2, mean of the crossings of each seed, ``make crx-accuracy-rtl``
   :header-rows: 1

   * - Channel
     - RTL (dB)
     - Float model (dB)
     - RTL crossings by seed (dB)
     - Float model crossings by seed (dB)
   * - AWGN
     - 14.23
     - 14.21
     - 14.21, 14.24, 14.22, 14.21, 14.27
     - 14.19, 14.23, 14.25, 14.23, 14.14
   * - Reference channel
     - 14.35
     - 14.41
     - 14.33, 14.36, 14.35, 14.36, 14.35
     - 14.38, 14.54, not reached, not reached, 14.32

.. list-table:: RTL against the targets, theory 13.90 dB
   :header-rows: 1

   * - Target
     - Figure
     - Measured
     - Verdict
   * - Implementation penalty, AWGN
     - within 0.5 dB of theory
     - 0.33 dB
     - met
   * - Implementation penalty, reference channel, after acquisition
     - within 0.5 dB of theory
     - 0.45 dB
     - met
   * - Fixed point against the float model, AWGN
     - within 0.15 dB
     - +0.02 dB (seeds -0.02 to +0.13 dB)
     - met
   * - Fixed point against the float model, reference channel
     - within 0.15 dB
     - -0.06 dB over seeds 1, 2 and 5 (seeds -0.18 to +0.04 dB)
     - met on the mean, with the float model's own spread wider than the
       target
   * - Tracking, 50 krad/s on the reference channel at 14.5 dB
     - no lock loss, within 0.2 dB of the static channel
     - no lock loss in 5 seeds, +0.02 to +0.12 dB
     - met

A positive difference means that the RTL needs more Es/N0. The spread of a
single seed's crossing, about 0.06 dB for the RTL on AWGN, comes mostly
from the channel draw (sampling phase, carrier phase, pilot lane), because
the count's own error is about 1% of the BER of a seed, or 0.02 dB. On AWGN
the pooled curves agree within 0.05 dB at every point. On the
reference channel the RTL is slightly better than the float model, which
switches from CMA to DD at a fixed word and finds the pilot lane from the
sent symbols, and whose seed 2 alone lies 0.18 dB above the RTL. The phase
search's share of the penalty is measured on the float model (section
"Phase search share"). The rest has not been split between the filter and
the quantization.

The same recipe was run again on the RTL of commit 3be8360, which has the
register reset change, ``crx_lock`` delayed to the output words, the
weak-pilot rule and the frequency detector's full gain counted over
updates made with the signal present, but not yet the slip confirmation
through guarded weak pilots (review finding RX17). It ran as ``make
crx-accuracy-rtl CRX_RTL_JOBS=3`` on 6 processors of a shared machine,
with the float model run again. All 55 RTL runs passed with no lock loss,
among them seed 2 at 13.75 dB on the reference channel, and each compared
every word with the reference model.

.. list-table:: Es/N0 at a BER of 1e-2 on the RTL of commit 3be8360, ``make crx-accuracy-rtl``
   :header-rows: 1

   * - Channel
     - RTL, mean (dB)
     - Penalty (dB)
     - RTL crossings by seed (dB)
     - RTL - float model by seed (dB)
     - RTL - float model, mean (dB)
   * - AWGN
     - 14.22
     - 0.32
     - 14.20, 14.23, 14.23, 14.20, 14.25
     - +0.01, 0.00, -0.02, -0.03, +0.12
     - +0.02
   * - Reference channel
     - 14.35
     - 0.45
     - 14.34, 14.36, 14.35, 14.36, 14.36
     - -0.04, -0.18, not reached, not reached, +0.04
     - -0.06 (seeds 1, 2 and 5)

The tracking point of that run gave +0.13, +0.07, +0.07, +0.08 and +0.02 dB
for seeds 1 to 5, with no lock loss.

For tracking, the polarization turns at 50 krad/s about a random Stokes
axis from the first word on, through the acquisition at 20 dB and the
measurement at 14.5 dB. The difference is read off the static curve of the
same seed, as the Es/N0 step that gives the static channel the rotating
channel's BER.

.. list-table:: Tracking at 14.5 dB on the reference channel, ``make crx-accuracy-rtl``
   :header-rows: 1

   * - Seed
     - Static BER
     - BER at 50 krad/s
     - Difference (dB)
     - Lock losses
   * - 1
     - 8.95e-3
     - 9.69e-3
     - +0.12
     - 0
   * - 2
     - 9.16e-3
     - 9.53e-3
     - +0.06
     - 0
   * - 3
     - 9.11e-3
     - 9.50e-3
     - +0.07
     - 0
   * - 4
     - 9.10e-3
     - 9.69e-3
     - +0.09
     - 0
   * - 5
     - 9.11e-3
     - 9.20e-3
     - +0.02
     - 0

The receiver does not always hold lock at a BER above 1.4e-2. Besides the
run at 13.75 dB above, two runs on the RTL of commit 18c52b1 lost lock on
AWGN, seed 1 at 13 dB (BER 2.1e-2) at word 14,093 and seed 2 at 13.5 dB
(BER 1.7e-2) at word 9,952, by ``tools/sim.sh crx_top_accuracy SEED
+channel=awgn +esn0_cdb=ESN0 +measure_words=6000``. In the second run one
word left the receiver unlocked and only partly erased (flags e0), which
the scoreboard and the top-level checker both reported, while the
reference model agreed with the RTL. That word broke the invariant that
no data symbol leaves unerased while the receiver is unlocked. These runs
fail, and they were not repeated on commit ffc950b. Since then
``crx_lock`` travels with the output words (chapter "Receiver interface
specification", section "Acquisition and lock"): the word whose events
drop lock leaves with ``crx_lock`` high and the LOCKED erasure rules, and
every word that leaves while ``crx_lock`` is low is erased whole, which
the top-level checker asserts in every test.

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
with no visible loss. The RTL, whose MU_DD resets to 7, follows 50 krad/s
on the reference channel (section "Fixed-point receiver").

Check
-----

The command of ``make crx-pycheck`` runs the float model on AWGN at 16 dB for 12,000 words
and passes when the BER lies between the theory at 16.3 dB and at 15.0 dB
(the model at most 1 dB worse than theory and at most 0.3 dB better) with
at least 200 errors counted. It measured 2.57e-3 against the bounds
1.31e-3 and 4.47e-3. With the decision grid deliberately set to 30 instead
of 32 the check fails (BER 1.07e-2).

Phase search share
------------------

``make crx-phase-share``, part of ``make pycheck``, runs the float model
twice on one channel and takes the difference as the phase search's share
of the penalty. The channel is AWGN with the plan's combined linewidth of
200 kHz, at 14 dB and seed 1, for 8,000 words (CMA for 3,000, BER over the
last 4,000), with the RTL's loop settings (MU_DD 7, the slope alone after
lock). The first run uses the phase search. The second replaces the
searched phase of every word after the CMA words by the phase of the word
and its two neighbours against their sent symbols
(``dv/py/crx_float_model.py --ideal-phase``). It keeps one phase per word
and the three-word window, but has no blind-search noise, no phase step of
pi/64 and no slip. Each BER is turned into the Es/N0 at which theory gives
it. The check fails if the penalty with the phase search exceeds the
plan's 0.5 dB, or if the ideal phase is not better than the search. It
took 22 processor-seconds, and it failed as it should with a search of 16
test phases instead of 32 (penalty 3.7 dB).

.. list-table:: Phase search share of the float model at BER near 1e-2
   :header-rows: 1

   * - Channel and run
     - BER, phase search
     - BER, ideal phase
     - Share (dB)
   * - AWGN, 200 kHz, 14 dB, ``make crx-phase-share``
     - 1.234e-2 (penalty 0.43 dB)
     - 1.083e-2 (penalty 0.22 dB)
     - 0.21
   * - AWGN, no phase noise, 15 dB, 12,000 words
     - 5.99e-3
     - 5.14e-3
     - 0.20
   * - Reference channel, 14 dB, 12,000 words (CMA for 6,000, BER over the
       last 5,000)
     - 1.297e-2
     - 1.172e-2
     - 0.17

The last two rows were run by hand with the options of the first plus
``--ideal-phase`` where it applies. The phase search takes 0.17 to 0.21 dB,
somewhat more than the plan's estimate of 0.16 dB, or a third of the
budget. Because the share is the same without phase noise, it comes from
the blind estimate's own noise at this Es/N0 rather than from tracking the
phase noise. The runs with the phase search leave out the regions whose
pilots disagree, which the ideal runs do not have, so these shares are not
overstated. The RTL's own point is ``crx_top_ber`` in ``make test``
(14.5 dB on a static channel, against theory and the reference model).

End to end through the FEC
--------------------------

The system test ``crx_system_long`` in ``make test`` connects the FEC's
transmit output through the testbench's channel to the receiver, and the
receiver's output to the FEC's receive input. The channel maps the coded
stream to 16QAM with the pilots and applies the reference channel (random
polarization, DGD 30 ps, 200 kHz, 200 MHz) at an Es/N0 of 15 dB. Every
register of both blocks keeps its reset value, ERASE_LIMIT (99) among them.
From the first clean block whose payload matches a transmitted one, the
test needs 200 blocks in a row that are clean, exact and in order.
``crx_system`` runs 30 blocks at 20 dB without the offset. A run of
``crx_system_long`` takes 29,732 input words and 3.5 to 5 minutes on a
shared machine.

At the end of a run the testbench prints a block report. It aligns the
receiver's output words with the transmitted stream by their signs, places
every output lane in its FEC block of 16,384 bits, and counts per block the
erased positions, the longest run of them, the columns that hold two or
more, and the wrong signs among the unerased LLRs. It lists the pilot
unit's events of the locked words that erase regions of the block:
disagreements, split into those at a weak pilot (a component below 1.5 L)
and those at a turned pilot, confirmed slips, and words flagged for loss of
signal, saturation or a metric outlier. Output words erased while the
receiver is unlocked are counted too.

.. list-table:: ``crx_system_long``, 200 FEC blocks at 15 dB on the reference channel
   :header-rows: 1

   * - Figure
     - Before the weak-pilot rule, seed 1
     - With it, seed 1
     - With it, seeds 2 to 5
   * - Clean blocks
     - 172
     - 200
     - 200 each
   * - Blocks with an exact payload
     - 198
     - 200
     - 200 each
   * - Weak pilots in locked words
     - 35
     - 32
     - not counted
   * - Disagreements at a weak pilot
     - 35
     - 0
     - 0
   * - Disagreements at a turned pilot, confirmed slips, flagged words,
       unlocked words
     - 0
     - 0
     - 0

Before the rule, every block that was not clean held the two erased
regions of one or two disagreements and nothing else. Each of the 35
disagreements was at a pilot whose signs were right but one of whose
components lay between 37 and 47, below the level of 48. A disagreement
erases two regions of 20 data symbols, 320 LLRs, which the erase flags
widen to 340 positions in one run. The FEC's low-confidence rules
(interface specification, section "Low confidence") flag such a block twice
over: 340 positions exceed ERASE_LIMIT, and a run of more than 131
positions sets the column rule (92 to 128 columns held two or more erased
positions). Of these blocks, 26 had an exact payload. Two blocks held two
disagreements each, 680 erased positions, and were reported uncorrectable
with a wrong payload. Each block held 51 to 80 wrong signs outside the
erasures, which the FEC corrected in every block without erasures.

Because one erased region (160 LLRs in 8 or 9 flags) already forms a run of
more than 131 positions, no setting of ERASE_LIMIT keeps a block with an
erased region clean, so the FEC's registers were left at their reset
values. The phase search made no slip that the pilots confirmed in these
runs, so the pilot rule was the only cause. The weak-pilot rule (chapter
"Pilot unit", section "Tracking") now lets a weak pilot with the predicted
signs agree when the valid pilots on both sides agree, which removed every
one of these disagreements. Seeds 2 to 5 were run by hand with
``tools/sim.sh crx_system_long SEED``, before the report counted weak
pilots. A weak pilot next to another weak pilot of the
same output still disagrees. With about 8e-4 weak pilots per pilot and
output at 15 dB, as measured before the rule, such a pair is expected about
once in 18 runs of 200 blocks, and would leave one or two blocks
low-confidence.
