Demapper
========

The demapper (imt_crx_demap) turns each released word of the pilot unit into
one word of the FEC's receive input. It drops the pilot symbol, computes
eight max-log LLRs per data symbol from the two polarizations, scales them by
the reciprocal of a running noise-variance estimate and saturates them to
5 bits. An erased symbol leaves with its eight LLRs at 0 and raises every
erase flag that covers one of its lanes. The output means exactly what
``rx_in_llr`` and ``rx_in_erase`` mean at the FEC: the LLR of lane i sits in
bits 5i+4..5i, and a positive LLR favours bit 0, so the FEC's hard decision
(1 for a negative LLR) is the demapper's nearest-level decision.

The unit has a constant latency of CRX_DEM_LAT (6) cycles: a word on
``pil_valid`` in cycle t leaves on ``crx_out_valid`` in cycle t + 6. It never
holds a word. Constants in capitals are those of
``rtl/include/imt_crx_params.vh`` and ``rtl/include/imt_crx_demap.vh``, and
L = CRX_LVL = 32.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk, rst_n
     - in
     - 1
     - Clock and the synchronized datapath reset
   * - cfg_llr_gain
     - in
     - 8
     - LLR_GAIN, unsigned in units of 1/16
   * - cfg_prior
     - in
     - 4
     - PRIOR, unsigned, in LLR steps
   * - pil_valid, pil_tag
     - in
     - 1, 16
     - Released word and its tag
   * - pil_lane
     - in
     - 5
     - Pilot lane P of the word, 0..20
   * - pil_x, pil_y
     - in
     - 420 each
     - 21 symbols per polarization, symbol j in bits 20j+19..20j, I in the
       low 10 bits and Q in the high 10 bits, two's complement
   * - pil_erase
     - in
     - 21
     - Bit j erases symbol lane j of both polarizations
   * - crx_out_valid, crx_out_llr, crx_out_erase
     - out
     - 1, 800, 8
     - Output word in the FEC's receive format
   * - dem_noise_x, dem_noise_y
     - out
     - 16 each
     - The noise estimates N_x and N_y in use
   * - dem_ev_word, dem_ev_erased
     - out
     - 1 each
     - With every output word; dem_ev_erased when any of its erase flags
       is set

Pilot removal and bit order
---------------------------

The 20 data symbols of a word are its 21 symbol lanes without lane P, in lane
order: data symbol s (0..19) is lane s for s < P and lane s + 1 for s >= P.
Data symbol s fills output lanes 8s..8s+7 in this order:

.. list-table::
   :header-rows: 1

   * - Lane
     - LLR
   * - 8s
     - X, I dimension, sign bit
   * - 8s + 1
     - X, I dimension, amplitude bit
   * - 8s + 2
     - X, Q dimension, sign bit
   * - 8s + 3
     - X, Q dimension, amplitude bit
   * - 8s + 4 .. 8s + 7
     - The same four for Y

The sign bit of a dimension is 0 for a positive level and the amplitude bit
is 0 for the inner level (L), as in the chapter "Receiver
microarchitecture", section "Conventions".

LLR arithmetic
--------------

Each dimension value r (-511..511) gives two LLRs. With a = \|r\|, the
max-log LLRs of Gray PAM-4 with levels -3L, -L, L, 3L and noise variance N
per complex symbol are 4L f / N, with

* sign bit: f_s = r for a <= 2L, and f_s = 2r - 2L sign(r) for a > 2L,
* amplitude bit: f_a = 2L - a.

The hardware forms the magnitudes \|f_s\| (0..958) and \|f_a\| (0..447) with
their signs (f_s is negative when r < 0, f_a when a > 2L) and multiplies by
the scale of the word's polarization:

1. S = LLR_GAIN x T[j] (unsigned, at most 129,540), with T and j from the
   noise estimate N of that polarization (next section), and h = p + 5.
2. ``q = (|f| * S) >> h`` and ``M = min(31, (q + 1) >> 1)``, an unsigned
   magnitude rounded to nearest with halves away from zero.
3. v = M when f >= 0 and -M when f < 0.
4. The sign-bit LLR is min(15, max(-15, v)). The amplitude-bit LLR is
   min(15, max(-15, v + PRIOR)).

So every LLR lies in -15..15 (CRX_LLR_MAX) and the code -16 never leaves the
unit. With LLR_GAIN = 16 the LLR is 4L f / N = 128 f / N in natural units
to within the table's accuracy, one LSB per unit, which is the input scale
that the FEC's default tables expect. The clamp at 31 before PRIOR changes no
result, because any larger magnitude saturates with any PRIOR.

Noise estimate
--------------

The estimate is the mean of \|r - d\|^2 over 1,024 counted data symbols
(CRX_NOISE_SYMS), kept separately for X and Y over the same symbols.

* A symbol counts when it is a data symbol (lane not P) and its
  ``pil_erase`` bit is 0. The same symbols count for X and Y.
* d is the decision per dimension: 3L for r >= 2L, L for 0 <= r < 2L, -L
  for -2L <= r < 0 and -3L for r < -2L. The symbol's error is
  e = (r_I - d_I)^2 + (r_Q - d_Q)^2, at most 344,450.
* The window state is a count C (0..1023) and the sums A_x and A_y, all 0
  after reset. For each word in tag order, let n be its number of counted
  symbols and need = 1024 - C. If n < need, the errors of all n are added to
  A and C becomes C + n. Otherwise the window completes at this word: the
  errors of the first ``need`` counted symbols in lane order are added, the
  new estimate of each polarization is N = min(65535, A >> 10) (A including
  those errors), and A and C return to 0. The other counted symbols of that
  word are dropped, so each window starts with a new word.
* An estimate from a window that completes at word w applies from word
  w + CRX_DEM_NOISE_DELAY (16) on, up to the word from which the next one
  applies. Before the first estimate applies, N = CRX_DEM_NOISE_INIT (512)
  for both polarizations.

A window needs at least 52 words, so two estimates never wait at once. The
estimates in use leave on ``dem_noise_x`` and ``dem_noise_y``, which change at
the edge that accepts (``pil_valid``) the word from which a new estimate
applies, and show in the NOISE register. Erased words neither count nor end a window, so while the
receiver is unlocked the estimate holds its last value.

Reciprocal table
----------------

The reciprocal of N comes from a 64-entry table after normalization by the
leading one. With N' = max(N, 1), let p be the position of the leading one of
N' (0..15) and j the six bits below it, zeros filled in from the right when
p < 6. That is, j = floor(N' x 64 / 2^p) - 64, and N' lies in
[2^p (1 + j/64), 2^p (1 + (j+1)/64)). The table holds

    T[j] = round(65536 / (129 + 2j)),  j = 0..63,

which is 2^9 over the midpoint of the interval. The division has an odd
divisor and so never ends in a half. T[0] = 508 and T[63] = 257, so every
entry fits in 9 bits (CRX_DEM_RECIP_W). The table is generated by
``scripts/gen_crx_recip.py`` into ``rtl/include/imt_crx_recip.vh`` and
committed with it. The scale 128 / N is then T[j] / 2^(p+2) within the
table's accuracy of 1%, which step 2 above applies together with
LLR_GAIN / 16.

Erasure
-------

A data symbol whose lane has its ``pil_erase`` bit set is erased. Its eight
LLRs are 0. Erase flag g (0..7) covers lanes 20g..20g+19 and is set exactly
when some erased data symbol s has a lane in that range, that is when
floor(8s/20) = g or floor((8s+7)/20) = g. The flag follows the erasure and
not the LLR values, so a symbol whose LLRs are 0 because its values are 0 sets
no flag. The pilot unit's erasure regions and whole-word erasures all arrive
through ``pil_erase``.

Settings
--------

The demapper copies ``cfg_llr_gain`` and ``cfg_prior`` into its own
registers when it accepts a word whose tag is a multiple of 64
(CRX_COMMIT_WORDS), and uses the copy for that word and the following ones.
The first word after the datapath reset has tag 0, so every word uses a
committed value.

Reset and status
----------------

The datapath reset empties the pipeline (``crx_out_valid`` low), clears the
window state and sets both estimates in use to CRX_DEM_NOISE_INIT, with no
estimate waiting. Data registers of the pipeline load only with a valid word
and have no reset. ``dem_ev_word`` is ``crx_out_valid``, and
``dem_ev_erased`` is ``crx_out_valid`` with any bit of ``crx_out_erase`` set.

Verification
------------

The unit testbench (``dv/crx/units/demap``, test ``crx_demap``) computes every
output word from this chapter with its own integer model: the max-log
differences by search over the four levels, the decisions as nearest levels
with ties to the higher one, and the table from its formula. It drives every
fixed pilot lane 0..20, then random lanes with valid gaps, erasures from
single lanes to whole words, clean symbols (the estimate falls to 0 and the
LLRs saturate), full-scale values (the estimate saturates at 65535), long
gaps, dense erasures, LLR_GAIN from 0 to 255 and PRIOR from 0 to 15 changing
at random cycles, and datapath resets in traffic followed by a word in the
first cycle after each. It checks every LLR, flag, event, the latency and
``dem_noise_x`` and ``dem_noise_y`` in every cycle. It also compares each
unerased LLR with the real-valued max-log value 128 f / N x LLR_GAIN / 16
(plus PRIOR), within 0.5 plus 1% of the value before PRIOR. A pass needs
12,000 output words, 120 estimates of which 2 saturated, 20,000 erased
symbols, 3 resets and every pilot lane.

The test ``crx_demap_model`` runs 20,000 words with gaps, erasures, noise
levels and setting changes through the unit and through the demapper of the
receiver's reference model, and compares every output word. The bound
checker ``imt_crx_demap_checker`` asserts that no LLR is -16, that erased
symbols are 0 with their flags set, the constant latency, that pilot lanes
and symbols are in range, that every select of the pilot-removal and
saturation multiplexers is one-hot, and that no two estimates wait at once.
