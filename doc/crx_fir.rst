Input unit and equalizer
========================

The input unit (``imt_crx_in``) registers every input word, clips it to a
symmetric range, counts its saturated samples, measures its power, prepends
the eight samples of history that the filter needs and tags it. The
equalizer (``imt_crx_fir``) is the 2x2 butterfly filter that turns the 42
samples of each polarization into 21 symbols of each output polarization.
Both are cycle stages: every accepted word moves on every cycle, so gaps in
the input pass through as gaps, and each unit has one constant latency.

Constants in capitals are those of the receiver's shared constants file,
and the buses are laid out as the Receiver microarchitecture chapter,
section "Buses", gives them. All numbers below are two's complement unless
said otherwise.

Input unit
----------

Accepting words
~~~~~~~~~~~~~~~

A word is accepted at a clock edge at which ``crx_in_valid`` is high and
the unit's datapath reset (the synchronized ``crx_rst_n``) is released.
Words that arrive while the reset is asserted are dropped. They get no tag,
are not counted and leave no history. The unit never refuses a word
otherwise.

The n-th accepted word after the release of the datapath reset, counting
from 0, carries the tag ``in_tag = n mod 2^16``. The tag wraps from 65535
to 0.

Clipping and saturation
~~~~~~~~~~~~~~~~~~~~~~~

Every component (I or Q) of every sample is clipped to -127..127, so the
only change is that -128 becomes -127. All later results use the clipped
values.

A component is saturated when its clipped value is +127 or -127, that is
when the converter delivered -128, -127 or +127. Both ends count, because a
converter driven past full scale gives both, and counting one end only
would make the count depend on the sign of the signal. A sample is
saturated when its I, its Q or both are saturated, and it counts once.

``in_sat_count`` is the number of saturated samples of the word over both
polarizations, 0 to 84. The word's SAT flag is set when
``in_sat_count > cfg_sat_limit``, both taken as unsigned numbers, so a
limit of 84 or more never sets it.

Power and loss of signal
~~~~~~~~~~~~~~~~~~~~~~~~

The power of a word is computed from the clipped components::

    S = sum over both polarizations and samples k = 0..41 of I_k^2 + Q_k^2
    P = floor(S / 64)

S is at most 84 x 2 x 127^2 = 2,709,672, so P lies in 0..42,338 and fits
CRX_POWER_W (16) bits without saturation. A signal whose samples have a
mean square magnitude of A per polarization gives P close to 84 A / 64. At
the specified input level of 44.7 codes rms per polarization (A = 2,000), P
is about 2,625.

The word's LOS flag is set when ``P < cfg_los_thresh``, both unsigned, so
a threshold of 0 never sets it. P itself is not a port.

Settings
~~~~~~~~

The unit reads ``cfg_sat_limit`` and ``cfg_los_thresh`` directly. The
count and the power are registered with the word, and both flags are
decoded from them against the settings during the cycle in which the word
is on the ``in_*`` bus. A commit takes place at the edge that ends the
cycle in which word 64m - 1 is on the bus, so words 64m onwards, and no
earlier word, see that commit. The SAT and LOS flags of word w therefore
use the settings committed for the commit interval that holds w, as the
Receiver microarchitecture chapter, section "Register commits", defines
them.

Extended word
~~~~~~~~~~~~~

``in_x_ext`` and ``in_y_ext`` each hold 50 clipped samples. Samples 0..7
are samples 34..41 of the previous accepted word, and samples 8..49 are
samples 0..41 of this word. For the first word after the datapath reset the
history samples are zero.

Gradient samples
~~~~~~~~~~~~~~~~

``in_grad_samples`` holds, for each gradient lane g (0..3, symbol lane L_g
= CRX_GRAD_LANE_g, that is 2, 7, 12 and 17), each input polarization p (0
for X, 1 for Y) and each tap k (0..8), the extended sample ``2 L_g + 8 - k``
of that polarization at bits 16(18g + 9p + k) + 15 .. 16(18g + 9p + k).
These are exactly the samples that tap k of the filters fed by polarization
p multiplies for output symbol L_g. The bus is valid with ``in_valid`` and
belongs to the same word as ``in_tag``.

Timing and reset
~~~~~~~~~~~~~~~~

The unit has three register stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Registered result
   * - 1
     - The input word and its valid bit as they arrive
   * - 2
     - Clipped samples, and for each of 14 groups of six samples the sum of
       I^2 + Q^2 and the number of saturated samples
   * - 3
     - Output: extended words, tag, count, power P

A word accepted at the edge that ends cycle t is on the ``in_*`` bus
during cycle t + 3, so ``in_valid`` is high 3 cycles after the cycle in
which ``crx_in_valid`` was high. The output registers hold their values
between words.

The datapath reset clears the valid bits, the tag counter, the output
registers and the history, so the first word after the reset gets tag 0
and zero history. Words inside the unit when the reset is asserted are
lost.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``crx_in_valid``, ``crx_in_x``, ``crx_in_y``
     - in
     - 1, 672, 672
     - Input word, 42 samples per polarization
   * - ``cfg_sat_limit``, ``cfg_los_thresh``
     - in
     - 7, 16
     - Committed SAT_LIMIT and LOS threshold
   * - ``in_valid``, ``in_tag``
     - out
     - 1, 16
     - One accepted word per cycle with ``in_valid`` high, and its tag
   * - ``in_x_ext``, ``in_y_ext``
     - out
     - 800 each
     - Extended words
   * - ``in_flags``
     - out
     - 2
     - LOS (bit CRX_WFLAG_LOS) and SAT (bit CRX_WFLAG_SAT)
   * - ``in_sat_count``
     - out
     - 7
     - Saturated samples of the word, 0..84
   * - ``in_grad_samples``
     - out
     - 1,152
     - Gradient samples of the word

Equalizer
---------

Filter
~~~~~~

The equalizer takes every word from the input unit together with the taps
on ``taps`` (the adaptation unit's applied taps) in the cycle in which
``in_valid`` is high. A word is filtered with exactly the taps present in
that cycle. With e_x and e_y the extended words (samples 0..49) and h the
taps (k = 0..8, each filter laid out on the tap bus as the Receiver
microarchitecture chapter gives it), output symbol j (0..20) is::

    S_x[j] = sum over k = 0..8 of hxx[k] * e_x[2j + 8 - k] + hxy[k] * e_y[2j + 8 - k]
    S_y[j] = sum over k = 0..8 of hyx[k] * e_x[2j + 8 - k] + hyy[k] * e_y[2j + 8 - k]

The products are complex and no operand is conjugated::

    (a + i b)(c + i d) = (a c - b d) + i (a d + b c)

The real and imaginary sums are exact. A tap lies in -2047..2047 and a
sample component in -127..127, so each sum lies within
+-36 x 127 x 2047 = +-9,358,884 and is held in 25 bits. Sample 49 of the
extended word is not used by this word. It is the history of the next
word.

Rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~

Each real sum S (the I part and the Q part separately) is scaled down by
2^CRX_FIR_SHIFT = 512 and rounded half away from zero::

    R = floor((S + 256) / 512)     for S >= 0
    R = -floor((256 - S) / 512)    for S < 0

R is then saturated symmetrically to +-CRX_SYM_MAX: values above 511 become
511 and values below -511 become -511. -512 never appears on the symbol bus.
For example S = 256 gives 1, S = -256 gives -1, S = 255 gives 0 and
S = -255 gives 0.

Output symbol j of each polarization goes to bits 20j + 19 .. 20j of
``fir_x`` and ``fir_y``, I in the low 10 bits and Q in the high 10 bits.
The tag and the word flags of the input word come out unchanged on
``fir_tag`` and ``fir_flags``.

Timing and reset
~~~~~~~~~~~~~~~~

The equalizer has five register stages, and every stage moves on every
cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Registered result
   * - 1
     - Extended words with the sum I + Q of every sample, taps with Q - I
       and I + Q of every tap, tag and flags
   * - 2
     - The 2,268 real products (three per complex product), 20 bits each
   * - 3
     - Sums of three complex products, six per output component, 22 bits
   * - 4
     - Full sums S, 25 bits
   * - 5
     - Output: rounded and saturated symbols, tag and flags

``fir_valid`` is high 5 cycles after the cycle in which ``in_valid`` was
high, for every word and with no exception. Counted from the port,
``fir_valid`` follows ``crx_in_valid`` by 8 cycles. The input stage and the
output registers load only with a valid word and hold it until the next
one. The registers between them load on every cycle, so they too hold the
last word through a gap.

The datapath reset clears the valid bits, tags and flags of every stage.
Words inside the equalizer when the reset is asserted are lost, and the
first output after the reset is the filtered word with tag 0.

Implementation
~~~~~~~~~~~~~~

Each complex product is formed from three real products. With a sample
a + ib and a tap c + id::

    k1 = c (a + b)     k2 = a (d - c)     k3 = b (c + d)
    real part = k1 - k3                   imaginary part = k1 + k2

The sums a + b (9 bits), d - c and c + d (13 bits each) are formed once per
sample and per tap before the input stage and shared by every product that
uses them. Each of k1, k2 and k3 is at most 519,938 in magnitude and is
registered on its own in 20 bits, so stage 2 holds the multipliers and
nothing else, and stage 3 adds six of them per group. The result is exact,
as with four real products. The three-multiply form needs 2,268 multipliers
instead of 3,024 and registers 60 bits per complex product instead of 76.

Two earlier versions were synthesized on the way to this one. Four real
products per complex product, with each pair added before its register,
missed the clock by 143 ps in the multiply stage, mostly in the fanout of
each sample bit to about 100 partial-product cells (609,913 cells). The
same with the four products registered apart met the clock with 130 ps to
spare at 688,550 cells and 74,011 flip-flops.

Both units were synthesized alone at the ASAP7 slow corner (RVT cells) with
the project's constraints at 2.5 ns (``tools/synth_top.sh imt_crx_fir
rtl/imt_crx_fir.f``, and likewise for ``imt_crx_in`` with a list of its
one file). No layout was run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Area (um^2)
     - Worst setup slack (ps)
   * - ``imt_crx_fir``
     - 598,841
     - 63,265
     - 88,351
     - +218
   * - ``imt_crx_in``
     - 27,159
     - 4,640
     - 3,932
     - +389

The product registers are about 45,000 of the equalizer's flip-flops.

The synthesized netlists of ``imt_crx_in`` and of the whole
``imt_crx_fir`` were proved equivalent to their RTL by the equivalence
checker (``tools/equiv_unit.sh UNIT LIST``, 250 s and 808 s).

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``in_valid``, ``in_tag``, ``in_flags``
     - in
     - 1, 16, 2
     - Word from the input unit
   * - ``in_x_ext``, ``in_y_ext``
     - in
     - 800 each
     - Extended words
   * - ``taps``
     - in
     - 864
     - Applied taps, sampled with the word
   * - ``fir_valid``, ``fir_tag``, ``fir_flags``
     - out
     - 1, 16, 2
     - Output word, its tag and flags
   * - ``fir_x``, ``fir_y``
     - out
     - 420 each
     - 21 symbols per output polarization, each component in -511..511

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``crx_in_valid``
     - ``in_valid``
     - 3
   * - ``in_valid``
     - ``fir_valid``
     - 5
   * - ``crx_in_valid``
     - ``fir_valid``
     - 8

Verification
------------

The testbench ``tb_crx_fir`` (``dv/crx/units/fir/tb_crx_fir.sv``, file
list ``dv/flists/crx_fir.f``) connects the input unit to the equalizer as
the top level does and drives the input port, the taps and the two settings.
Its own model, written from the formulas of this chapter, predicts every
word at both outputs, and the test fails on the first difference. You run it
with ``tools/sim.sh crx_fir SEED``, and ``+words=N`` sets the number of
words that must be checked (3,000 by default).

For every word the testbench checks the following:

* ``in_valid`` comes exactly 3 cycles after the word was accepted and
  ``fir_valid`` exactly 5 cycles after ``in_valid``, with no other valid
  output, and nothing is left in flight after the run.
* The tag counts the words accepted since the last datapath reset.
* Both extended words, the saturated-sample count, the power P (read inside
  the unit, since it is not a port), both flags and all 72 gradient samples
  match the model.
* The flags use the settings of the word's commit interval. The testbench
  commits its settings the way the register unit does (a copy on every
  cycle until the first word, then at the edge after word 64m - 1) and
  keeps a list of the committed values per interval.
* Every symbol of both output polarizations matches the model, which
  filters with the taps present on the bus in the word's ``in_valid``
  cycle.

The stimulus changes in phases of 20 to 200 words. Samples are uniform
8-bit values, 16QAM-like levels at a random gain with noise (reaching the
converter limits at high gain), small values for loss of signal, mixes and
runs of -128, -127 and +127, constant words whose power is known, and zero
words. Taps are uniform over -2047..2047, a unit center tap with small side
taps, a center tap of 1,500 to 2,047 (which places symbols at and near
+-511), or a mix of +-2047, 0 and random values. New taps are applied only
after an edge at which the equalizer took a word, as the adaptation unit
does. Valid gaps run from none to 80%, the settings change at random,
including thresholds set exactly to a word's power, and the datapath reset
is asserted six times in mid-traffic for 1 to 5 cycles, three times between
clock edges and three times at a clock edge as the reset synchronizer does,
with a word in the first cycle after its release in about half of them.

The test prints ``TEST PASSED`` only if no check failed, at least the
requested number of words was checked at the equalizer output, and each of
these cases was reached: raw -128, -127 and +127, a word with all 84
samples saturated, both values of both flags, a count equal to the limit
and a power equal to the threshold, a commit that changed the settings,
output saturation at both ends, outputs inside the range and exactly at
+-511, rounding ties of both signs, taps at +-2047, tap changes, resets with
words in flight (two of them at a clock edge), a word at the release of the
reset, back-to-back words, gaps and nonzero history.

The bound checkers (``dv/crx/checkers/imt_crx_in_checker.sv``,
``imt_crx_fir_checker.sv`` and ``imt_crx_fir_sym_checker.sv``) assert, in
every test that includes them:

* One output word per input word at the constant latency of each unit, and
  no valid output in reset. The expected valid bits run in a shift register
  of the checker that the reset clears, since words inside a unit are lost
  at a reset.
* Tags in order from 0 after the reset, and the equalizer's tag and flags
  equal to those of its input word.
* No -128 in an extended word, no -2048 in a tap, no -512 on the symbol
  buses, a saturated-sample count of at most 84.
* The history of each word equal to the end of the previous one, and the
  gradient bus equal to its layout.
* One-hot saturation selects (above, below, inside) in every symbol tree.
  These are the only multi-way selects of both units.

Runs
~~~~

The test passed on seeds 1 to 8 in the simulator, on seed 3 with a random
start state of ``imt_crx_fir`` and on seed 4 with one of ``imt_crx_in``
(``SIM_RANDOM_INIT=imt_crx_fir tools/sim.sh crx_fir 3``), and with 20,000
words on seed 9. ``crx_fir_wrap`` runs the same testbench for at least
70,000 words (``+words=70000 +require_wrap``), so that the tag wraps from
65535 to 0 after the last reset, and fails if it does not. It passed on seed
1 with 84,008 words checked. The testbench was also built with Verilator
with the flags of the project's coverage build (``--coverage-line``) and
passed on seeds 1 and 2 and on the wrap run. Together these three runs
covered all 62 line and branch points of ``imt_crx_in.v``, ``imt_crx_fir.v``
and ``imt_crx_fir_sym.v``.

Faults put into the RTL by hand were each caught: rounding half up, a
saturation bound off by one, the Q component left out of the saturation
test, ``<=`` for ``<`` in the LOS test, ``>=`` for ``>`` in the SAT test,
taps sampled one edge late, the sign of k3 in the real part, d + c in place
of d - c, a sample sum without sign extension, a skipped tag, a missing
clip of -128, wrong history after reset, a power shifted by one more bit,
flags taken one stage early and a saturation select that is not one-hot
(caught by the bound checker as well).
