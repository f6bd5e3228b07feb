SISO lane testbench
===================

imt_siso has a testbench of its own, ``tb_siso`` in ``dv/siso/tb_siso.sv``.
It drives the eight lanes with one transaction per cycle and compares every
output value with the lane model in ``dv/model/imt_lane_model.sv``, which is
written from the SISO lane definition in the chapter Decoding algorithm.
The model and the testbench were written without reading the RTL.

Structure
---------

The testbench is built from plain classes connected by a mailbox and a
virtual interface:

=============== ============================================================
class           role
=============== ============================================================
siso_generator  builds the directed items, then the constrained-random items
siso_driver     drives each item away from the clock edge, with idle gaps
                and one reset in mid-traffic
siso_monitor    samples inputs and outputs through a clocking block
siso_scoreboard predicts each item with the lane model and compares it
=============== ============================================================

An item carries the tags (ctx, col, group, pass), alpha, beta, clip and one
line of R and C for each of the eight lanes.

What is checked
---------------

For every item that is accepted the scoreboard checks the following:

* The output appears exactly 16 cycles after the input was sampled, and no
  output appears without an input.
* ctx, col, group and pass come out unchanged.
* The decision of every position matches the model in all six passes.
* The next R (sign and magnitude) matches in passes 1 to 5. It is not
  checked in pass 6, where it is don't-care.
* h matches in passes 3 to 5, the passes that write it.
* The input seen at the ports equals the item that was generated.

The test also fails when the watchdog expires, when out_valid is unknown or
asserted during reset, or when one of the cover points listed at the end of
the log was never reached.

During reset the driver holds siso_in_valid high with junk on the data, and
the scoreboard expects no output for it. The items in flight when reset is
asserted are dropped, and the first item after reset is driven in the first
cycle after the release.

Stimulus
--------

Each random lane is a codeword of a random 120-bit message, encoded by the
model, sent over BPSK with AWGN at an Eb/N0 between 0 and 10 dB, rounded to
a 5-bit input code and conditioned into C with a random gain. One lane in
eight has an erasure burst of 20 positions. R is C plus an extrinsic term
that leans towards the transmitted bit, with noise, saturated at 31. The
pass is random in 1 to 6, and alpha, beta and clip take 0 and 31 more often
than other values. Items run back to back with random idle gaps.

Note that in pass 1 the lane must ignore R, and in pass 6 it must ignore C.
Both are still driven, with values that differ from the ones the lane should
use, so a lane that reads them is caught.

Directed cases
--------------

The directed items run first.

=============================== ==============================================
case                            content
=============================== ==============================================
single error, equal magnitudes  a codeword with one flipped position, every
                                position of the line once, all magnitudes equal
single error, random magnitudes the same with random magnitudes, where the
                                flipped position is never more reliable than
                                the three least reliable others together
double error                    two flipped positions, equal or random
                                magnitudes
tied reliabilities              2 to 12 positions share the lowest
                                reliability, a whole line has one value, and
                                positions 0 to 3 may be the tied ones
all-zero reliabilities          R and C magnitudes 0 with codeword and random
                                signs
largest magnitudes              R magnitude 31 and C magnitude 15 everywhere
most negative input code        C conditioned from the code -16, at unity gain
                                (magnitude 15) and at random gains
alpha, beta and clip extremes   every combination of 0 and 31 in every pass
=============================== ==============================================

Running the test
----------------

Run the test in the simulator from the repository root with::

    tools/sim.sh siso SEED [plusargs]

The test prints its progress and ends with ``TEST PASSED`` or
``TEST FAILED``. These plusargs are read:

======================= =====================================================
plusarg                 effect
======================= =====================================================
``+items=N``            number of random items after the directed ones
                        (1500 by default)
``+seed=N``             seed of the stimulus, set by the runner
``+dump_single=PATH``   writes the single-error cases to PATH
``+model_selftest``     checks the model alone and never starts the DUT
======================= =====================================================

The same testbench builds in Verilator 5.052 with
``verilator --binary --timing -f dv/flists/siso.f --top-module tb_siso``.
Run the binary with ``+verilator+seed+N``. Verilator stops at the first
mismatch unless you add ``+verilator+error+limit+100``, and a failing run
exits with a nonzero code either way.

Single-error dump
-----------------

With ``+dump_single`` every single-error lane writes one line with four
fields: the magnitude variant (``equal`` or ``random``), the flipped position,
the lane's input hard decisions and its output decisions. The last two are
32-digit hex numbers in which bit j is position j. The hard decisions are
the signs of C in pass 1 and the signs of R otherwise. The output decisions
are those of the design, or of the model in the self-test. Each output
decision must be the codeword that a hard-decision decoder of the extended
Hamming code finds, so an independent decoder can check the file.

A relative PATH is taken from the folder that the simulator runs in, which is
the repository root when you use ``tools/sim.sh``. Give a path in your build
folder to keep the work tree clean.

Model self-test
---------------

With ``+model_selftest`` the testbench checks the model against properties
that do not depend on the design, on every directed and random item:

* The syndrome columns are distinct and nonzero and match the examples of
  the chapter Decoding algorithm, section Component code.
* Encoded rows and product-code blocks are codewords.
* Conditioning is symmetric, and the code -16 conditions like -15.
* Every candidate and every decision is a codeword, and the decision has the
  least metric.
* The reduced competitor search gives the same result as a search over all
  128 positions.
* W, X and Z stay in their ranges, and the magnitude of X never exceeds clip.
* Flipping the signs of R and C by a codeword flips the decision and the next
  R by the same codeword and leaves the magnitudes unchanged.
* A single error is corrected, and a clean codeword at high SNR decodes to
  itself.
* A noisy product-code block decodes with early termination, and its block
  result reports the flipped bits, the payload and the mean.

Results
-------

============================================= ======== ====================
run                                           seeds    result
============================================= ======== ====================
model self-test, 1000 random items            1 to 3   passed
design, 1500 random items                     1 to 3   passed, no mismatch
design, 5000 random items                     11 to 14 passed, no mismatch
design from a random start state, 300 items   7 and 8  passed, no mismatch
Verilator build, 300 random items             1        passed
narrowed registers, 1500 random items         1 and 2  passed, no mismatch
narrowed registers, random start state        3        passed, no mismatch
============================================= ======== ====================

The last two rows are the lane after its constant register bits were
removed (chapter SISO lane pipeline, section Widths), run with
``tools/sim.sh siso SEED``, and for seed 3 with ``SIM_RANDOM_INIT=imt_siso``.

A run of 4,610 items covers about 10,400 cycles. Its time is dominated by the
build, and it takes well under a minute in the simulator. In Verilator the
build of imt_siso takes several minutes, and each call of randomize() costs
about 40 ms, so a run of 1,500 random items spends over a minute in the
solver.

Planted faults
--------------

Four rows of the mutant table change a line of the lane, and ``make
mutants`` runs each of them against this test at seed 1.

===== ================================================= ======================
row   fault                                             verdict
===== ================================================= ======================
M27   the slot decision takes AND in place of XOR       killed
M28   a merge entry is ORed with its select             killed
M29   a scattered slot is cleared with a narrower zero  survives, proved
                                                        equivalent
M30   a correction on a flipped position adds its       survives, waived
      reliability to the metric
===== ================================================= ======================

M29 is proved equivalent by ``make equiv``. M30 cannot be killed. The
pattern whose correction lands on one of its own flipped positions forms the
same codeword as the pattern without that flip, which decodes with the
correct metric and a lower index. That pattern is ahead of it in every
decision and competitor search, so the inflated metric never wins. The
equivalence holds only across the whole lane, which no proof covers.
