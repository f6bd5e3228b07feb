Phase search
============

The phase search (``imt_crx_bps``) removes the remaining carrier phase of
each polarization once per word. It rotates every symbol of a word by 32
test phases spread over a quarter turn, measures the squared distance of
each rotated symbol to the nearest 16QAM point, sums the distances over the
word and over a window of three words, and takes the test phase with the
smallest sum. An unwrap extends the winner to a 7-bit index over the full
circle, and the word is derotated by that index. The two polarizations are
handled alike and independently.

The unit is a word stage. It holds word w until the metrics of word w+1
exist, so word w leaves exactly 10 cycles after word w+1 arrives on
``nco_valid``. Valid gaps change only the timing. The unwrapped index is
never corrected from outside: slips are resolved by the pilot unit.

Notation is that of the chapter "Frequency unit": rnd(v, s) rounds v / 2^s
halves away from zero, sat(v, M) limits to -M..M, and derot(z, phi) is the
derotation of that chapter.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - nco_valid, nco_tag, nco_x, nco_y, nco_flags
     - 1, 16, 420, 420, 2
     - Word from the frequency unit
   * - cfg_bps_limit
     - 8
     - Committed BPS_LIMIT, an unsigned ratio with 5 fraction bits
   * - bps_valid, bps_tag, bps_flags
     - 1, 16, 2
     - Word w, 10 cycles after nco_valid of word w+1; the flags pass
       unchanged
   * - bps_x, bps_y
     - 420, 420
     - Word w derotated by its unwrapped index
   * - bps_u_x, bps_u_y
     - 7, 7
     - Unwrapped index u of word w, 128 steps a circle
   * - bps_outlier_x, bps_outlier_y
     - 1, 1
     - The word's minimum metric exceeds BPS_LIMIT times the running mean
       plus a floor (section "Outlier flag")

Metric
------

For every symbol z of the word (all 21 lanes, the pilot included) and every
test phase b = 0..31 the unit computes a capped squared distance. The input
is first reduced to a quarter:

.. code-block:: text

    r = rnd(z, 2)                                   per part, -128..128
    v_r = (r_r C[b] + r_i Sn[b] + 32) >>> 6
    v_i = (r_i C[b] - r_r Sn[b] + 32) >>> 6
    C[b]  = round(128 cos(2 pi (b - 16) / 128))
    Sn[b] = round(128 sin(2 pi (b - 16) / 128))

with the table rounded halves away from zero. The rotated parts v are
rounded halves up (``>>>`` is the arithmetic shift), so that the rounding
constant joins the adder tree of the products. v is z rotated by
exp(-i 2 pi (b-16) / 128) in units of half a symbol step, so the levels
+-L and +-3L are +-16 and +-48. Each part is compared with its nearest
level by the decision rule of the receiver (48 at 32 or more, 16 from 0 to
below 32, -16 from -32 to below 0, -48 below -32):

.. code-block:: text

    t_r = v_r - level(v_r),   t_i = v_i - level(v_i)
    m_b = min(t_r^2 + t_i^2, 511)

The cap of 511 keeps an outlier from outweighing the word. Inside the grid
the distance is at most 16 per part, so only points outside the outer
levels or beyond a corner are capped. The word sum W_b(w) is the sum of m_b
over the 21 symbols (at most 10,731).

Window and decision
-------------------

The window sum of word w adds its neighbours:

.. code-block:: text

    T_b(w) = W_b(w-1) + W_b(w) + W_b(w+1)

W_b(-1) = 0 for the first word after the datapath reset. The winner b*(w) is
the b with the smallest T_b(w), the lowest b on a tie.

The unwrapped index u(w) is 7 bits, 128 steps a circle, and its candidates
are (b* - 16 + 32 q) mod 128 for q = 0..3. The one taken is at a step
distance of at most 16 from u(w-1), the step -16 on a tie:

.. code-block:: text

    s    = ((b*(w) - u(w-1)) mod 32) - 16              -16..15
    u(w) = (u(w-1) + s) mod 128

with u(-1) = 0 after the datapath reset, so u(0) = b*(0) - 16 mod 128.

Derotation
----------

Word w of each polarization is derotated by exp(-i 2 pi u(w) / 128) in two
steps: the fine phase f = u mod 32 from a constant table, then the quarter
a = u >> 5 by swap and negate:

.. code-block:: text

    c = S[256 - 8f],  s = S[8f]                     (S: the sine table)
    p_r = sat(rnd(z_r c + z_i s, 11), 511)
    p_i = sat(rnd(z_i c - z_r s, 11), 511)
    a = 0: (p_r, p_i)    a = 1: (p_i, -p_r)
    a = 2: (-p_r, -p_i)  a = 3: (-p_i, p_r)

The result equals derot(z, 8u) of the frequency unit bit for bit. The unit
turns the input by the quarter before the fine rotation, which gives the
same result, because rounding and saturation are odd functions. The
outputs are bps_x and bps_y, with bps_u_x and bps_u_y.

Outlier flag
------------

The minimum metric of word w is its own sum at the winner,
m(w) = W_{b*(w)}(w). A running mean is kept as A, 16 times the mean, in 18
bits. BPS_LIMIT is the value that belongs to word w itself, the copy taken
at word 64 floor(w/64), even though word w is decided when word w+1
arrives:

.. code-block:: text

    word 0:      flag = 0,  A(0) = 16 m(0)
    word 1:      flag = 0,  A(1) = A(0) - (A(0) >> 4) + m(1)
    word w >= 2: bound = BPS_LIMIT A(w-2) + 512 F
                 flag  = (512 m(w) > bound)
                 m'    = flag ? bound >> 9 : m(w)
                 A(w)  = A(w-1) - (A(w-1) >> 4) + m'

The flag compares m(w) with BPS_LIMIT / 32 times the mean (A / 16) after
word w-2, plus a floor F = CRX_BPS_FLOOR = 1536. The mean is taken one word
behind so that the multiply stays out of the update loop. The floor is
three capped symbols. A quarter-turn step of the channel inside a word
leaves two or three symbols at an intermediate phase, each near the cap,
and at a high SNR these alone would exceed a multiple of the small mean. A
noise burst or a step of other than a quarter turn raises the metric of
every symbol and still exceeds the bound.

The bound of word w is formed while word w-1 is decided, so the unit reads
the BPS_LIMIT of interval m from ``cfg_bps_limit`` (through a register) when
word 64m-1 leaves the minimum search. The register commit for interval m
has always happened by then, because it takes place when the input unit
accepts word 64m-1.

An outlier word still updates the mean, with its metric clipped to the
bound, so the mean can follow a real change of the noise level by up to
BPS_LIMIT / 32 - 1 of itself every 16 words.

The word metric is a sum of 42 capped squared distances, so it spreads by
about a quarter of its mean whatever the SNR. Without the floor, a
BPS_LIMIT of 64 (twice the mean) flagged a clean word about once in 2,000
words of the reference model, and 96 (three times the mean) none in 12,000
words, so 96, the reset value, is the one to use. The floor only lowers
these rates.

Reset values
------------

The datapath reset clears the held word, W(-1), u(-1) and A, and the first
word after the reset is word 0. No output leaves until word 1 arrives.

Pipeline and latency
--------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Registered result
   * - 1
     - Input word, and the odd multiples 1, 3, .., 15 of r of every part
   * - 2
     - Rotated parts v for every symbol and test phase
   * - 3
     - m_b for every symbol and test phase
   * - 4
     - W_b of the arriving word (the word in the hold registers is the
       previous one)
   * - 5
     - Window sums and the first two levels of the minimum search
   * - 6
     - b* of the held word
   * - 7
     - u and m of the word
   * - 8
     - Outlier flag, fine table values, the word turned by its quarter
   * - 9
     - The fine derotation of every part as a carry-save pair (radix-4 Booth
       rows of the turned parts against c and s, and the rounding constant,
       reduced by 3:2 compressors)
   * - 10
     - Output word, rounded from the pair and from the pair less one, which
       are added side by side, and saturated

Stages 1 to 4 are cycle stages. The hold registers take the word in stage
4 when the next word reaches stage 4, and the released word then passes
stages 5 to 10 one per cycle. So bps_valid for word w is asserted 10 cycles
after nco_valid of word w+1.

Budget
------

The phase search rotates 1,344 symbols by constants every cycle (21
symbols, 2 polarizations, 32 test phases). The quarter-size input (9 bits)
and the half-step output resolution keep each rotation to two 9-bit
constant products per part, and the clamp of the distance to 23 keeps each
square to 5 bits. Every coefficient is at most 8 bits, so each product is
the sum of two odd multiples of r, one per nibble of the coefficient,
shifted into place. The input stage registers the eight odd multiples once
for all 32 test phases. The receiver's plan estimates that 32 test phases and one
phase per word leave about 2.35 degrees rms at a 200 kHz linewidth, 0.16 dB
of the 0.5 dB implementation penalty. That share, and the cost of the
reduced metric precision, have not been measured on the RTL yet.

Checks
------

The bound checker ``imt_crx_bps_checker`` asserts that no output part is
-512, that every word after the first leaves exactly 10 cycles after the
next word arrives, in tag order with its flags, that the number of words
out equals the number in minus the one held, that u moves by at most 16
steps a word, and that the quarter select and the winner of the minimum
search are one-hot.
