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
     - Clipped samples, saturated-sample count, 14 partial power sums of
       six samples each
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

The equalizer has five register stages. Every stage moves on every cycle,
and a data register loads only when its stage holds a valid word.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Registered result
   * - 1
     - Extended words, taps, tag and flags
   * - 2
     - The 756 complex products, real and imaginary part each 20 bits
   * - 3
     - Sums of three products (six per output component), 22 bits
   * - 4
     - Full sums S, 25 bits
   * - 5
     - Output: rounded and saturated symbols, tag and flags

``fir_valid`` is high 5 cycles after the cycle in which ``in_valid`` was
high, for every word and with no exception. Counted from the port,
``fir_valid`` follows ``crx_in_valid`` by 8 cycles. The output registers
hold their values between words.

The datapath reset clears the valid bits, tags and flags of every stage.
Words inside the equalizer when the reset is asserted are lost, and the
first output after the reset is the filtered word with tag 0.

Each complex product takes four real 8 x 12 multiplies, 3,024 per cycle in
all. The three-multiply form was not used. It saves about a sixth of the
partial-product bits, but leaves three products per tap and sample instead
of two merged sums, so the product registers and the adder trees grow by
half.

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
