Decoding accuracy
=================

The accuracy of the decoder is measured against a floating-point max-log
Chase-Pyndiah model with a channel generator of its own. The model decodes
the same product code as the block with the same search as the SISO lane
(4 least reliable positions, 16 test patterns, extended Hamming syndrome
decoding, max-log competitor metric, beta where no competitor exists) over
six passes, rows first. It keeps every value in floating point and applies
no clipping, no saturation and no quantization, so
R_next = C + alpha_m x W with W = d x (M_competitor - M_decision) - R.
Its lane was compared with a brute-force evaluation of the candidates on
random lines and agrees with it.

A second model implements the Decoding algorithm chapter bit for bit in
NumPy, including conditioning, the block mean and its table lookup for the
next block, and the lane's integer arithmetic. It gives an early estimate of
the fixed-point loss before the RTL curve exists. Both models run every line
of a pass, and many blocks, as one vectorized array operation.

Channel
-------

Every block carries the default alignment word and a random payload, is
encoded by the model's own NumPy encoder and sent with BPSK, bit 0 as +1
and Es = 1, over real AWGN. The SNR is given as Eb/N0 per payload bit. The
code rate counts the alignment word as overhead, R = 14,336 / 16,384 = 0.875,
so Es/N0 = R x Eb/N0 and the noise variance per sample is
sigma^2 = 1 / (2 R Eb/N0). The channel LLR is 2y / sigma^2, positive for bit 0.
Each Eb/N0 point has its own seed, so the two models see the same blocks and
the same noise at a point.

The fixed-point input code is the LLR times the input scale Q, rounded to
the nearest integer and saturated to -16..15. Q is 1 LSB per LLR unit. You
must drive the RTL with the same convention for its curve to be comparable.

Float equivalents of the tables
-------------------------------

The float model takes the default register tables of ``imt_regmap.vh``.
Alpha of pass m is the register code divided by 16. Beta of pass m is the
integer beta that the lane receives, min(31, (beta_m x scale + 8) >> 4),
divided by Q, because one LSB of the fixed-point R is 1/Q LLR units. With
the default scale of 16 and Q = 1 this gives:

===== ===== ====== ==========
pass  alpha beta   clip bound
===== ===== ====== ==========
1     0.5   8      none
2     0.5   10     none
3     0.625 12     none
4     0.625 14     none
5     0.75  16     none
===== ===== ====== ==========

The fixed-point model uses the same tables, gain 8, a clip bound of
min(31, 8 + 2 x mean) from the previous block's mean, entry 15 for the first
block of each point, and early termination off. Early termination was also
run and gave the same crossing.

Measured curves
---------------

Each point decodes 200 blocks (2,867,200 payload bits).

======== ========== ===============
Eb/N0 dB float BER  fixed-point BER
======== ========== ===============
3.8      7.56e-3    9.15e-3
3.9      3.51e-3    4.75e-3
4.0      1.64e-3    2.25e-3
4.1      4.92e-4    7.49e-4
4.2      4.64e-5    9.84e-5
4.3      8.37e-6    1.36e-5
4.4      0          2.79e-6
4.5      0          0
======== ========== ===============

The crossing of BER 1e-4 is found by linear interpolation of log10(BER)
between the last point at or above 1e-4 and the next point with errors. The
float model crosses at 4.167 dB and the fixed-point model at 4.199 dB, a gap
of 0.032 dB against the 0.25 dB allowed (``make accuracy``).

The float model is tied to the fixed-point beta, so a smaller beta also
improves the reference. Each row below is a float curve and a fixed-point
curve run with the same settings (crossings in dB). The row for Q = 1 and the
default beta codes was measured with the lane rule for positions without
reliability. The other rows were measured before that rule was added and
were not run again. At the default settings the rule moved the fixed-point
crossing by 0.003 dB.

====== ============== ===== ===== ======
Q      beta codes     float fixed gap
====== ============== ===== ===== ======
0.5    8,10,12,14,16  4.338 4.465 +0.126
0.75   8,10,12,14,16  4.235 4.312 +0.077
1      8,10,12,14,16  4.167 4.199 +0.032
1.5    8,10,12,14,16  4.109 4.134 +0.026
2      8,10,12,14,16  4.051 4.109 +0.058
1.5    4,5,6,7,8      4.002 4.013 +0.011
2      4,5,6,7,8      3.974 3.993 +0.019
====== ============== ===== ===== ======

Every setting meets the target. Halving the beta codes (or setting the beta
scale of the mean table to 8) with Q of 1.5 or 2 moves the fixed-point
crossing down by about 0.2 dB. The float model with beta of 1 to 2 LLR units
crosses at 3.98 dB, so the default fixed-point curve lies 0.22 dB from the
best float curve measured.

Running
-------

``make accuracy`` runs both models over 3.8 to 4.5 dB in steps of 0.1 dB and
compares the curves. Each curve takes about one minute. You can run the steps
yourself:

.. code-block:: sh

   python3 dv/py/imt_float_model.py --csv build/accuracy/float.csv
   python3 dv/py/imt_fixed_model.py --csv build/accuracy/fixed.csv
   python3 dv/py/ber_compare.py build/accuracy/float.csv build/accuracy/fixed.csv

Both models accept ``--ebn0``, ``--blocks``, ``--alpha``, ``--beta``,
``--scale`` and ``--llr-scale``, and the fixed-point model also ``--gain``,
``--clip-base`` and ``--early-term``. ``imt_float_model.py --self-test``
checks its encoder against galois and decodes a noiseless block.

A curve file has the columns ebn0_db, blocks, bit_errors and bits. The
comparison fails when the gap exceeds 0.25 dB in either direction, or when a
curve has no point at or above 1e-4 followed by a point with errors below
it. Points without errors are not used for the crossing, so the grid must be
fine enough to place a measured point below 1e-4.

RTL curve
---------

``make accuracy-rtl`` runs the top-level test ``top_ber`` once per Eb/N0
point, in parallel. The test sends 200 random-payload blocks through the
design's own transmitter and the testbench channel with the convention above
(Q = 1, no erasures, gaps or slips, default registers) and compares every
received payload with the transmitted one. The frame quality drop runs at its
default settings. Near the threshold most blocks are uncorrectable, and the
quality drop counts them only when they have a rival (interface
specification, section "Frame quality drop"), which a random payload seldom
gives. The true phase must therefore be kept, and the test fails when it is
left. Every framed block must come out once and in order as the transmitted
block after the previous one, ``rx_lock`` must rise once and never fall, and
the LOCK_LOSS counter and the lock-lost interrupt bit must stay 0. The
testbench draws its own noise, so the RTL and the models see different noise
samples.

For every point the target prints the framed and released blocks, the rises
and falls of ``rx_lock`` and the lock-lost blocks from the test's log. It
fails when a point did not run to a result, measured fewer than 200 blocks,
released fewer blocks than it framed, lost the lock, or reported a block
clean with payload errors.

.. list-table:: Measured with ``make accuracy-rtl``, 200 blocks per point
   :header-rows: 1

   * - Eb/N0 (dB)
     - Float BER
     - RTL BER
   * - 3.8
     - 7.56e-3
     - 9.82e-3
   * - 3.9
     - 3.51e-3
     - 5.51e-3
   * - 4.0
     - 1.64e-3
     - 2.46e-3
   * - 4.1
     - 4.92e-4
     - 7.09e-4
   * - 4.2
     - 4.64e-5
     - 1.59e-4
   * - 4.3
     - 8.37e-6
     - 1.81e-5
   * - 4.4
     - 0
     - 3.49e-6
   * - 4.5
     - 0
     - 0

The RTL crosses BER 1e-4 at 4.221 dB and the float model at 4.167 dB, a gap
of 0.054 dB against the limit of 0.25 dB. The figures were measured on commit
d7f2e08, whose framer counts a block toward the quality drop only when it had
a rival, at the default settings (FAIL_DIST 4 and FAIL_LIMIT 4 included). At
every point ``rx_lock`` rose once and never fell, no block was flagged
lock-lost, and all 208 framed blocks came out in order, 1,664 in all. The
run took 343 s on 3 jobs of a shared machine. The RTL before the rival rule
gave the same bit errors at every point with the same seeds.

Erasure bursts in noise
-----------------------

A block is low-confidence, and never clean, when at least 4 of its columns
hold 2 or more erased positions each (interface specification, section "Low
confidence"). The depth was 4 until finding R4-4 of the design review.
``make erasure-trial`` measures on the bit-exact model how many noisy blocks
with one erasure burst are decoded wrong and would be reported clean under
each depth.

Every block is drawn and sent as for the curves above (Q = 1), decoded at the
reset value of every register except ERASE_LIMIT (below), with early
termination on, and its status is formed by the rules of the chapter "Decoding
algorithm". The input codes under a burst are random, as in the testbench, and
the erased positions get magnitude 0 and keep that random sign. Blocks are
decoded in batches of 50, in order from a receive reset, so the first block of
a batch uses mean-table entry 15. A block is wrong when its payload differs
from the sent payload. It is wrong and clean when it is also a codeword of the
product code with the sent alignment field and no low-confidence rule holds.

.. list-table:: Burst classes
   :header-rows: 1

   * - Class
     - Erasures
     - Column rule
   * - run
     - One run of n consecutive positions, n drawn uniformly from 100 to
       131, at any start
     - Set at neither depth
   * - rows
     - The erase groups that wipe two whole adjacent rows, at a random row and
       block start lane. When the burst stays within 280 positions, two draws
       in three add one more group before or after it (256 to 280 erased)
     - Set at depth 2, not at depth 4
   * - none
     - No erasure
     - Not set

A burst inside a block erases a multiple of 20 positions, so only 100 and
120 occur there. The other lengths of the run class occur where the block
start or end cuts a burst. The decoder sees only which positions are
erased, not the erase groups, so these blocks stand in for every single burst
of 100 or more positions that the rules leave unflagged.

.. list-table:: Measured with ``make erasure-trial JOBS=3`` (seed 1). Rates in parentheses are 95% Clopper-Pearson intervals.
   :header-rows: 1

   * - Eb/N0 (dB)
     - Class
     - Blocks
     - Wrong
     - Wrong and clean, depth 4
     - Wrong and clean, depth 2
   * - 5.25
     - run
     - 30,000
     - 0
     - 0 (0 to 0.012%)
     - 0 (0 to 0.012%)
   * - 5.25
     - rows
     - 20,000
     - 20
     - 6 (0.011 to 0.065%)
     - 0 (0 to 0.018%)
   * - 5.25
     - none
     - 30,000
     - 0
     - 0 (0 to 0.012%)
     - 0 (0 to 0.012%)
   * - 4.5
     - run
     - 30,000
     - 601
     - 7 (0.009 to 0.048%)
     - 7 (0.009 to 0.048%)
   * - 4.5
     - rows
     - 20,000
     - 10,373
     - 147 (0.62 to 0.86%)
     - 0 (0 to 0.018%)
   * - 4.5
     - none
     - 30,000
     - 21
     - 0 (0 to 0.012%)
     - 0 (0 to 0.012%)

Depth 2 flags every block of the rows class, so none of them is reported
clean. It also flags the blocks of that class that decode correctly, 19,979
of 20,000 at 5.25 dB and 9,353 at 4.5 dB, which depth 4 reported clean. The
wrong and clean blocks that the trial prints as examples lie 16 bits from the
sent block, on a weight-16 codeword. At 4.5 dB the run class still gives
wrong and clean blocks at both depths, 3 with runs of 100 to 119 positions
and 4 with runs of 120 to 127, while 30,000 blocks without erasures gave
none.

Runs of exactly 100 and 120 positions, the lengths of 5 and 6 whole erase
flags, were also run alone at 4.5 dB:

.. code-block:: sh

   make erasure-trial JOBS=3 ERASURE_ARGS="--no-cover --ebn0 4.5 --run-length 120:120 --rows-blocks 0 --none-blocks 0"
   make erasure-trial JOBS=3 ERASURE_ARGS="--no-cover --ebn0 4.5 --run-length 100:100 --rows-blocks 0 --none-blocks 0"

Of 30,000 blocks with a run of 120 positions, 690 were wrong and 10 were
wrong and clean at both depths (0.016 to 0.061%). Of 30,000 with a run of 100
positions, 429 were wrong and 4 were wrong and clean (0.004 to 0.034%). The
column rule at depth 2 therefore does not remove every wrong and clean block
that one burst can cause in noise. Each of these runs takes 4 minutes.

The trial holds ERASE_LIMIT at 280, the earlier reset value, so that the
column rule decides alone. Shorter runs and blocks without erasures near the
decoder's threshold were run the same way, 20,000 blocks per run length
(seeds 120, 140, 160 and 180) and 10,000 blocks without erasures at 4.2 dB
(seed 11), for example:

.. code-block:: sh

   make erasure-trial JOBS=3 ERASURE_SEED=160 ERASURE_ARGS="--no-cover --ebn0 4.5 --run-length 60:60 --run-blocks 20000 --rows-blocks 0 --none-blocks 0"
   make erasure-trial JOBS=3 ERASURE_SEED=11 ERASURE_ARGS="--no-cover --ebn0 4.2 --run-blocks 0 --rows-blocks 0 --none-blocks 10000"

.. list-table:: Wrong and clean blocks by run length, column rule at depth 2
   :header-rows: 1

   * - Eb/N0 (dB)
     - Erased run
     - Blocks
     - Wrong
     - Wrong and clean
   * - 4.5
     - 20
     - 20,000
     - 28
     - 0 (0 to 0.018%)
   * - 4.5
     - 40
     - 20,000
     - 46
     - 0 (0 to 0.018%)
   * - 4.5
     - 60
     - 20,000
     - 101
     - 1 (0.000 to 0.028%)
   * - 4.5
     - 80
     - 20,000
     - 184
     - 2 (0.001 to 0.036%)
   * - 4.5
     - 100
     - 30,000
     - 429
     - 4 (0.004 to 0.034%)
   * - 4.5
     - 120
     - 30,000
     - 690
     - 10 (0.016 to 0.061%)
   * - 4.5
     - none
     - 30,000
     - 21
     - 0 (0 to 0.012%)
   * - 4.2
     - none
     - 10,000
     - 1,803
     - 1 (0.000 to 0.056%)

About 1 in 100 of the blocks that an erased run leads astray ends on another
codeword and is reported clean, against 1 in 1,803 without erasures. The
rate of wrong and clean blocks grows with the run, so no erasure count
removes it entirely. ERASE_LIMIT resets to 99 because runs of 100 positions
and more, 5 or more whole erase flags, gave the highest rates. A block with a
shorter run at 4.5 dB came out wrong and clean about as often as a block
without erasures at 4.2 dB, near the decoder's threshold. You can set
ERASE_LIMIT lower to flag shorter bursts as well, at the cost of flagging
blocks that decode correctly.

The top-level testbench sends round(4y) at the code rate 14,400/16,384,
which gives smaller input codes than the channel above. This run measures
that channel at 5.25 dB:

.. code-block:: sh

   make erasure-trial JOBS=3 ERASURE_ARGS="--no-cover --channel testbench --ebn0 5.25 --run-blocks 10000 --rows-blocks 10000 --none-blocks 10000"

The rows class gave 430 wrong blocks of 10,000 and 65 wrong and clean at
depth 4 (0.50 to 0.83%), and none at depth 2. The run class gave 2 wrong
blocks, 1 of them clean at both depths, and the blocks without erasures gave
no wrong block.

The default run takes 23 to 26 minutes on 3 processes (``JOBS=3``) of a shared
machine. You can choose another seed with ``ERASURE_SEED`` and pass further
options of ``dv/py/erasure_trial.py`` in ``ERASURE_ARGS``, such as ``--ebn0``,
the block count of each class, ``--run-length`` and ``--channel``.

Before the trial the target checks the specification's claims on erasures
and weight-16 codewords, and it fails when one does not hold. For every run
length from 1 to 280 and every start column, one run sets the column rule
exactly when it is longer than 131 positions. Against all 85,344 weight-4
codewords of the component code, one run of at most 131 positions covers at
most 7 of the 16 positions of a weight-16 codeword. The same bound holds for
any number of bursts. Two whole 20-position erase groups that share a column
share at least 4, so a block without the column rule erases each column at
most once with whole groups and at most once more with the cut groups at the
block start and end, and only 3 columns twice. Such a block therefore holds
at most 131 erased positions, whatever ERASE_LIMIT is, and covers at most 7
positions of a weight-16 codeword. The check finds bursts that reach 7.

These were not measured: the RTL, several bursts in one block, bursts of
fewer than 100 positions other than the runs of 20 to 80 at 4.5 dB, bursts
of 132 to 255 positions other than two whole rows, other Eb/N0 points, other
register settings, and erased positions that carry the channel value instead
of a random code.
