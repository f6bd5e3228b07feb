Receiver microarchitecture
==========================

The receiver is a pipeline of nine units that pass one input word at a time.
A word is 42 samples of each polarization on the input side and 21 symbols
of each polarization after the equalizer. Every accepted input word gets a
tag, the word index counted from the release of the datapath reset modulo
2^16, and the tag travels with the word through every unit. There is no
backpressure. The units, their signals and the timing rules below are the
contract between the units. The bit-exact arithmetic of each unit is given
in its own chapter.

.. code-block:: none

    crx_in --> in --> fir --> nco --> bps --> pilot --> demap --> crx_out
               |  gradient  ^ taps   ^ freq    |   feedback, events
               |  samples   |        |         v
               +--------> adapt <----+------- acq
                                       APB --> regs

Constants in capitals are those of ``rtl/include/imt_crx_params.vh``.

Stages and word timing
----------------------

Two kinds of stage exist. A cycle stage moves its word on every cycle with a
valid bit, so bubbles flow through it. A word stage holds words until later
words arrive and moves only when a word arrives. The phase search holds word
w until word w+1 has reached it. The pilot unit holds words in a delay line
of CRX_PILOT_DELAY words and releases word w when word w+4 reaches it. Every
unit has a constant number of cycles from its input word to its output word
(for the word stages, counted from the arrival of the word that releases it).
Output word w therefore leaves a constant number of cycles after input word
w+5 is accepted.

Every loop is defined in words. A result computed from words up to w takes
effect at the datapath input from a fixed later word, never from a cycle.
The rules:

* A tap update computed from the gradients of words (k-1)U-D_A+1 to kU-D_A
  applies to words kU onwards, with U = 2^u and D_A = CRX_D_A. A control
  decision of the acquisition unit made at the release of word w (tap
  re-initialization) is applied with the update whose window holds word w.
* A frequency update computed from the detector interval of words
  64k..64k+63 applies from a word fixed in the frequency chapter, at least
  CRX_D_A words after the end of the interval. A frequency reload decided at
  the release of word w applies from the first word b with b a multiple of
  CRX_FREQ_WORDS and b >= w + CRX_D_A.
* The acquisition state after the events of released word w applies to
  every word released after w (pilot unit, adaptation, demapper).

Each of these has a hardware latency shorter than its word delay when the
input has no gaps. With gaps the hardware holds the result until its word.

Register commits
----------------

Registers are written into a pending copy. The committed copy (the cfg_*
signals) takes the pending copy at the clock edge that accepts an input word
whose tag is 63 modulo CRX_COMMIT_WORDS, so it holds from the next word, a
multiple of CRX_COMMIT_WORDS, onwards. A write counts for a commit edge only
if its access phase completed before that edge. The committed copy is reset
with the datapath, and from the end of that reset until the datapath
accepts its first word it takes the pending copy on every cycle.

Each unit reads the cfg_* signals it uses into a local copy when its own
stage processes a word whose tag is a multiple of CRX_COMMIT_WORDS, and uses
that copy for that word and the following ones. Because no word spends more
than CRX_COMMIT_WORDS accepted words in the pipeline, every unit has taken
the settings of one commit before the next commit changes them. The input
unit reads cfg_* directly, since the commit edge is the one before its
boundary word. ``cfg_restart`` and ``cfg_tap_load`` are commands: each is 1
in exactly one commit interval after its write.

Buses
-----

.. list-table::
   :header-rows: 1

   * - Bus
     - Layout
   * - Input sample
     - 16 bits, I in bits 7..0 and Q in bits 15..8, two's complement. Sample
       k of a word sits at bits 16k+15..16k, sample 0 first in time
   * - Extended word (in_x_ext, in_y_ext)
     - 50 samples. Samples 0..7 are samples 34..41 of the previous accepted
       word (zero for word 0), samples 8..49 are samples 0..41 of this word.
       Every component is clipped to -127..127
   * - Symbol bus (fir_*, nco_*, bps_*, pil_*)
     - 21 symbols of 20 bits. Symbol j sits at bits 20j+19..20j, I in the low
       10 bits and Q in the high 10 bits, range -511..511
   * - Tap bus (adapt_taps, cfg_tap_values)
     - Tap k of filter f (CRX_F_XX, CRX_F_XY, CRX_F_YX, CRX_F_YY) sits at bits
       24(9f+k)+23..24(9f+k), I in the low 12 bits and Q in the high 12 bits,
       range -2047..2047
   * - Gradient samples (in_grad_samples)
     - For gradient lane g (symbol lane CRX_GRAD_LANE_g), input polarization
       p (0 for X, 1 for Y) and tap k, the extended sample 2L+8-k of that
       polarization at bits 16(18g+9p+k)+15..16(18g+9p+k)
   * - Word flags (*_flags)
     - Bit CRX_WFLAG_LOS: loss of signal. Bit CRX_WFLAG_SAT: more saturated
       samples than SAT_LIMIT. Set by the input unit and carried unchanged

Equalizer output symbol j of polarization X is
``sum over k of hxx[k] e_x[2j+8-k] + hxy[k] e_y[2j+8-k]``, and Y uses hyx and
hyy, with e the extended word. The center tap is k = CRX_TAP_CENTER.

Conventions
-----------

These conventions are shared by every unit and by the reference model.

* Phases. The frequency unit derotates symbol j by ``exp(-i 2 pi phi_j/1024)``
  with phi_j its 10-bit table phase. The phase search derotates a whole
  word by ``exp(-i 2 pi u/128)``, u being the unwrapped 7-bit index; test
  phase b (0..31) is the index ``b - 16``, so b = 16 is no rotation, and u
  adds the quadrant in steps of 32. The pilot unit then rotates a word by
  ``exp(-i pi q/2)``, q being its tracked quadrant correction (0..3). The
  total phase of a symbol is the sum of the three.
* Decisions. Each dimension decides -3L, -L, +L or +3L with L = CRX_LVL:
  +3L at 2L or more, +L from 0 to below 2L, -L from -2L to below 0 and -3L
  below -2L. The Gray label of a dimension is a sign bit (0 for positive)
  and an amplitude bit (0 for the inner level).
* Pilots. A pilot is (+-3L, +-3L). Pilot k of a polarization carries bits
  b[2k] for I and b[2k+1] for Q of that polarization's sequence, 0 giving
  +3L. The X sequence obeys b[n] = b[n-6] xor b[n-7] (x^7 + x^6 + 1) and the
  Y sequence b[n] = b[n-3] xor b[n-7] (x^7 + x^3 + 1). The pilots of both
  polarizations sit in the same symbol lane of every input word.
* Input level. The receiver is specified for 16QAM levels of 16 and 48 ADC
  codes per dimension at its input (44.7 codes rms per polarization), so
  the initialized taps (center tap CRX_TAP_ONE, FIR_SHIFT) place the symbols
  on the grid of L and 3L.
* Gradient mode. The gradient of word w is a CMA gradient while the
  acquisition state at the release of word w (after the events of word w-1)
  is not LOCKED, and a decision-directed one when it is LOCKED and
  pil_fb_dd of that equalizer output is set; otherwise the word gives none.

Signals between units
---------------------

.. list-table::
   :header-rows: 1

   * - Signals
     - From, to
     - Meaning and timing
   * - in_valid, in_tag, in_x_ext, in_y_ext, in_flags, in_sat_count, in_grad_samples
     - in to fir, adapt, regs
     - One registered word per in_valid
   * - adapt_taps
     - adapt to fir, regs
     - The applied taps. The equalizer samples them in the cycle it accepts
       in_valid. They change only at the edge that accepts the last word
       before an update boundary, so word kU and later see the new taps
   * - fir_valid, fir_tag, fir_x, fir_y, fir_flags
     - fir to nco, adapt
     - Equalizer output word
   * - nco_valid, nco_tag, nco_x, nco_y, nco_flags, nco_grad_phase
     - nco to bps, adapt
     - Derotated word, and for each gradient lane the 10-bit phase
       (1024 steps a circle) by which that symbol was derotated
   * - nco_freq
     - nco to regs
     - Current per-symbol phase increment
   * - bps_valid, bps_tag, bps_x, bps_y, bps_u_x, bps_u_y, bps_outlier_x, bps_outlier_y, bps_flags
     - bps to pilot, adapt, nco
     - Word derotated by the phase search, its unwrapped phase index per
       polarization (128 steps a circle) and the metric outlier flag
   * - pil_valid, pil_tag, pil_lane, pil_x, pil_y, pil_erase
     - pilot to demap
     - Released word after whole-symbol alignment, polarization order and
       quadrant correction. pil_lane is the common pilot lane, and
       pil_erase has one bit per lane
   * - pil_fb_*
     - pilot to adapt, nco
     - For each equalizer output (before any swap or alignment) of the
       released word: the tracked quadrant correction, whether the word may
       give a decision-directed gradient, its own pilot lane and the
       predicted pilot (I then Q, 0 for +3)
   * - pil_ev_*
     - pilot to acq, regs
     - Events of the released word, in the same cycle as pil_fb_valid
   * - pil_lane_*, pil_rot_*, pil_poly_*, pil_swap, pil_skew
     - pilot to regs
     - Status
   * - acq_state, acq_locked
     - acq to pilot, adapt, nco, regs
     - State after the last released word's events. They change only in the
       cycle after pil_ev_valid
   * - acq_restart, acq_reinit_all, acq_reinit_y, acq_freq_reload
     - acq to pilot, adapt, nco
     - One-cycle decisions in the cycle after pil_ev_valid of the deciding
       word, applied by the rules of the section on word timing
   * - acq_ev_lock_gain, acq_ev_lock_loss
     - acq to regs
     - One-cycle events
   * - crx_out_*
     - demap to the port
     - Output word, the 20 data symbols of one input word
   * - dem_noise_*, dem_ev_word, dem_ev_erased
     - demap to regs
     - Noise estimate and one event per output word

Resets
------

``crx_rst_n`` resets every unit and, of the register unit, only the
committed copy and the commit state: the word index starts at 0, the taps
are initialized, the frequency takes FREQ_INIT and the acquisition starts
in CMA. ``presetn`` resets the registers, the pending settings, counters
and interrupt state only, and leaves the committed copy to change at its
next commit edge. Both pins are synchronized by their own wrappers.
