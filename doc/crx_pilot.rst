Pilot unit
==========

The pilot unit (``imt_crx_pilot``) takes the words of the phase search and
gives the demapper words whose two polarizations are aligned to one pilot
lane, put in the transmitted order and turned into the transmitted quadrant,
with an erase flag on every lane that it cannot vouch for. It finds the
pilot lane of each equalizer output, locks a PRBS checker on each output,
tracks the quadrant of each output from its pilots and confirms or rejects
quadrant slips. The quadrant is tracked here alone, and the phase search
never gets a correction back.

Every word enters a delay line of CRX_PILOT_DELAY (4) words. Word w is
released when word w+4 arrives, and every decision of the unit is made at a
release. The pilots of words w+1 to w+4 are then in the line (word w+4 has
just entered it), which is what lets a slip be confirmed before the words
around it leave. The delay does not depend on any setting.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``imt_crx_pilot``
     - Delay line, release stage, pilot reads, regions, erasures, turn,
       swap and output register
   * - ``imt_crx_pilot_lane``
     - Lane power sums and the sequencer that picks the lanes, applies the
       margin and aligns them
   * - ``imt_crx_pilot_sync``
     - The eight PRBS checkers of one output and its generator until sync
   * - ``imt_crx_pilot_track``
     - Generator, predictions, slip decisions and quadrant pair of one
       output

Constants in capitals are those of the receiver's shared constants include
file. Equalizer outputs are called X and Y before any swap, and the released
polarizations X and Y after it. The acquisition state S of a release is the
value of ``acq_state`` in the release cycle, which is the state after the
events of the previous release (chapter "Acquisition control").

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``cfg_lane_margin[7:0]``
     - in
     - Lane search margin m, in 1/64 of the second lane's power
   * - ``cfg_slip_confirm[1:0]``
     - in
     - SLIP_CONFIRM, pilots that confirm a slip (1 to 3, 0 acts as 1)
   * - ``acq_state``, ``acq_restart``
     - in
     - Acquisition state and the restart command pulse
   * - ``bps_valid``, ``bps_tag``, ``bps_x``, ``bps_y``, ``bps_outlier_x``, ``bps_outlier_y``, ``bps_flags``
     - in
     - Word of the phase search
   * - ``pil_valid``, ``pil_tag``, ``pil_lane``, ``pil_x``, ``pil_y``, ``pil_erase[20:0]``
     - out
     - Released word towards the demapper
   * - ``pil_fb_valid``, ``pil_fb_tag``, ``pil_fb_quad_*``, ``pil_fb_dd_*``, ``pil_fb_lane_*``, ``pil_fb_pilot_*``
     - out
     - Feedback per equalizer output for the released word
   * - ``pil_ev_valid``, ``pil_ev_tag``, ``pil_ev_flags``, ``pil_ev_lane_ok``, ``pil_ev_lane_fail``, ``pil_ev_sync_ok``, ``pil_ev_singular``, ``pil_ev_disagree``, ``pil_ev_slip``
     - out
     - Events of the released word
   * - ``pil_lane_x``, ``pil_lane_y``, ``pil_rot_x``, ``pil_rot_y``, ``pil_poly_x``, ``pil_poly_y``, ``pil_swap``, ``pil_skew``
     - out
     - Status

Timing
------

Let the word that releases word w (word w+4) be on ``bps_valid`` in cycle t.
The release cycle of word w is t+1. In that cycle ``pil_ev_valid`` and
``pil_fb_valid`` are high, with ``pil_ev_tag`` and ``pil_fb_tag`` equal to
the tag of word w. The events and feedback are driven from registers of
the unit in the release cycle, so ``imt_crx_acq`` can take them at the end
of the same cycle and present the new state at the next release even with
gap-free input. ``pil_valid`` is high in cycle t+2 with released word w.
The first four words after the datapath reset release nothing. Every later
word releases exactly one word, in order.

Note that the events and the feedback are combinational outputs of the
release cycle, so the path from the delay line through the pilot decisions
to the acquisition state closes within one cycle. The pilot unit and the
acquisition unit, synthesized together alone at 2.5 ns at the slow corner
(``tools/synth_top.sh`` with a wrapper of the two that is not kept), leave
289 ps of slack before layout and 29 ps in the layout estimate, on a path
into the acquisition counter. The same run on the units without the
weak-pilot rule of section Tracking gave 233 ps and 32 ps. With weak
confirming pilots and the read of pilot w+4, a wrapper of the two with the
feedback and status outputs at ports leaves 289 ps before layout and 30 ps
in the layout estimate, the latter on a path from the lane register to
``pil_fb_dd_x``. The units from before that change give 244 ps and 37 ps in
the same wrapper.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``bps_valid`` of word w+4
     - ``pil_ev_valid``, ``pil_fb_valid`` of word w
     - 1
   * - ``bps_valid`` of word w+4
     - ``pil_valid`` of word w
     - 2

Symbols and pilots
------------------

A symbol has I in bits 9..0 and Q in bits 19..10, two's complement, and
lane j sits at bits 20j+19..20j of the word (chapter "Receiver
microarchitecture", section "Buses").

A pilot is read from its sign bits and checked against the corner level.
Its corner index c is 0 for (+,+), 1 for (-,+), 2 for (-,-) and 3 for (+,-),
the sign being negative for a value below zero. The pilot is valid only if
both |I| >= 48 and |Q| >= 48, that is 1.5 L with L = CRX_LVL. The level
lies below the decision level 2 L on purpose: at the operating Es/N0 and
phase error, 2 L failed enough pilots to reach LOSS_LIMIT, while 1.5 L
still lies between the inner and the outer level, so that a data symbol
with an inner component is mostly rejected. A pilot bit pair (b_I, b_Q) has the corner index of
the signs it sends (0 gives +3L). The rotation of a received pilot against
a predicted one is n = (c_received - c_predicted) mod 4, so that the
received pilot is the predicted one times i^n. Every pilot has a corner and
a rotation, valid or not. A pilot that is not valid is called weak. The PRBS
checkers never take a weak pilot as correct, and section Tracking says when
a weak pilot agrees with the tracked quadrant or confirms a slip.

Quadrant correction q (0..3) turns a symbol by ``exp(-i pi q/2)``:

.. list-table::
   :header-rows: 1

   * - q
     - Out I
     - Out Q
   * - 0
     - I
     - Q
   * - 1
     - Q
     - -I
   * - 2
     - -I
     - -Q
   * - 3
     - -Q
     - I

A negated value of -512, which the phase search never produces, gives 511.

Lane search
-----------

The lane search runs while S is LANE. Its release counter n starts at 0 at
the first LANE release and counts every LANE release. At each release with
n below CRX_LANE_WORDS (256), the power ``I^2 + Q^2`` of every lane of the
arriving word (word w+4, not the released one) of each raw equalizer output
(``bps_x`` and ``bps_y``, before alignment and swap) is added to a 28-bit sum per
lane and per equalizer output. At n = 0 the sums are loaded rather than
added. The sums cannot overflow.

After the sum of the release with n = 255 the unit picks, for each output,
the best lane b (largest sum, the lowest lane on equal sums) and the second
power P2, the largest sum among the other 20 lanes. An output passes when

``64 * P_b > (64 + m) * P2``

computed exactly, m being the margin of the local settings (below) as it
stands at the release with n = 255. Equal
sums therefore never pass. Let l_x and l_y be the best lanes and
s = (l_y - l_x) mod 21.

.. list-table::
   :header-rows: 1

   * - s
     - Delayed output
     - Delay d
     - Common lane L
   * - 0
     - none
     - 0
     - l_x
   * - 1, 2
     - X
     - s
     - l_y
   * - 19, 20
     - Y
     - 21 - s
     - l_x
   * - 3 to 18
     - search fails
     -
     -

The result is reported at the release with n = 295, 40 releases after the
last sum, after which n returns to 0 and a new search starts if S stays
LANE. The release with n = 295 gives ``pil_ev_lane_ok`` if both outputs
pass and s is within CRX_ALIGN_MAX (2) of 0 mod 21, and
``pil_ev_lane_fail`` otherwise. On success the lane result (l_x, l_y, d,
which output is delayed, L) takes effect from the next release. A failed
search leaves the previous result in place. When S is not LANE the counter
is held at 0.

Whole-symbol alignment
----------------------

The delayed output is read d symbols late across the word boundary: aligned
symbol j of word w is raw symbol j - d of word w for j >= d, and raw symbol
21 + j - d of word w-1 for j < d. The other output is not delayed. Both
pilots then sit in lane L. The pilot of output p in aligned word k is raw
symbol l_p of raw word k - wrap_p, where wrap_p is 1 if l_p + d_p >= 21 (the
pilot of a delayed output at lane 19 or 20 lands in the next word).

Before the first successful search the result is l_x = l_y = L = 0 and
d = 0.

PRBS checkers
-------------

While S is SYNC, each release feeds the aligned pilot of word w+1 of each
output to that output's eight checkers. Checker h = 4P + r (poly P, 0 for
x^7 + x^6 + 1 and 1 for x^7 + x^3 + 1, rotation r = 0..3) turns the pilot
back by r (corner index c - r mod 4) and reads the bits b_I, b_Q of that
corner. It keeps the last seven bits in a register R, R[0] the newest, and
predicts

.. list-table::
   :header-rows: 1

   * - Poly
     - Predicted b_I
     - Predicted b_Q
   * - 0
     - R[5] xor R[6]
     - R[4] xor R[5]
   * - 1
     - R[2] xor R[6]
     - R[1] xor R[5]

A pilot is correct for a checker if it is valid, the checker has already
taken four pilots, and both bits equal the prediction. The checker then
shifts both bits of the turned-back corner in (R becomes R[4:0], b_I, b_Q),
whether correct or not, and a weak pilot shifts in the bits of its
turned-back signs in the same way. A correct
pilot adds one to the checker's run count, any other pilot sets it to 0.
The pilot count saturates at 4.

An output locks when one of its checkers reaches a run of CRX_SYNC_PILOTS
(16). If several reach it at the same pilot, the lowest h wins. A locked
output stops its checkers and keeps the winning P and r and a generator
state G, equal to that checker's R. From then on G advances by its own
predictions at every release. The output that locked first waits in this
way for the other, and keeps checking its pilots while it waits: at every
SYNC release its pilot, turned back by r, must be valid and its bits must
equal the prediction of G. On a miss the output unlocks, and its checkers
start again with that pilot as their first. A miss at the release at which
the other output locks therefore prevents the sync.

At the release at which both outputs are locked for the first time:

* If X holds poly 0 and Y poly 1, or X poly 1 and Y poly 0, the release
  gives ``pil_ev_sync_ok``. The swap is set if X holds poly 1.
* If both hold one poly, the release gives ``pil_ev_singular``, and nothing
  is kept.

All checkers, locks and run counts are cleared at every release at which S
is not SYNC, and on reset.

Tracking
--------

A sync at release w (sync pilot w+1) loads the tracker of each output p:
its quadrant T_p takes r_p at pilots w and w+1, and both pilots count as
agreeing. From the next release on, S is LOCKED and the tracker runs.

At a LOCKED release w the decision pilot is pilot w+1. For each output, let
T be its quadrant at pilot w and q1, q2, q3, q4 the rotations of pilots
w+1, w+2, w+3, w+4 against their predictions, minus T, mod 4. Pilot w+j
(j = 2 or 3) confirms a rotation q1 when qj = q1 and either pilot w+j is
valid, or pilot w+j+1 is valid with q(j+1) = q1. With C the local
SLIP_CONFIRM, the decision at pilot w+1 is:

* q1 = 0 and pilot w+1 valid: the pilot agrees, and T stays.
* q1 = 0, pilot w+1 weak, the decision at pilot w an agreement or a slip,
  and pilot w+2 valid with q2 = 0: the pilot agrees, and T stays.
* q1 nonzero, pilot w+1 valid, pilot w+2 confirming q1 if C >= 2, and
  pilot w+3 confirming q1 if C = 3: a slip is confirmed at pilot w+1, and
  T becomes T + q1 from pilot w+1 on.
* otherwise: a disagreement at pilot w+1, and T stays.

A weak pilot w+1 is therefore never a slip, also with C = 1. Pilot w+4 is
read only to confirm a weak pilot w+3 at C = 3. When pilot w+2 and w+3 are
both weak, pilot w+3 cannot help pilot w+2, so no slip is confirmed at
C = 2 or 3.

The second rule keeps a weak pilot from erasing two regions. At an Es/N0 of
15 dB about one pilot component in 2,400 falls below 1.5 L through noise and
phase error, while its signs stay right, and the two erased regions (up to 340
positions) made the FEC block that held them low-confidence. The valid
pilots on both sides guard the case in which the pilot lane holds data,
after a sample slip, because a data symbol agrees by its signs alone in one
case of four. A weak confirming pilot is guarded in the same way, by the
valid slip pilot or confirming pilot before it and the valid pilot after
it, all with the rotation of the slip. The decision at pilot w is an
agreement or a slip only if pilot w was valid, since a weak pilot w would
have needed pilot w+1 valid. A slip at pilot w counts here like an
agreement because pilot w agrees with the new T.

Pilots w+2 and w+3 are then judged again at their own releases against the
new T, so the pilots that confirmed a slip agree, weak ones included: the
decision before a weak confirming pilot is the slip or an agreement, and the
pilot after it is valid with rotation 0 against the new T. One step whose
confirming pilots hold a weak one therefore gives one slip, no disagreement
and one erased region. A weak pilot at the step itself, or just before it,
still gives a disagreement and then the slip, and two erased regions.

The release gives ``pil_ev_slip`` if either output confirms a slip, and
``pil_ev_disagree`` if either output disagrees (both can be set, from
different outputs). Each release counts at most one of each.

The predictions come from G. After the release G holds the state after
pilot w+1.

Regions and erasures
--------------------

Region k is the data between pilots k-1 and k in the aligned stream. Region
k is erased if, for either output, the decision at pilot k is a slip or a
disagreement, or the decision at pilot k-1 is a disagreement. A slip at
pilot k-1 does not erase region k.

Released word w holds the end of region w in lanes 0..L-1 and the start of
region w+1 in lanes L+1..20. Lanes 0..L-1 of output p are turned by its
quadrant at pilot w-1 and lanes L..20 by its quadrant at pilot w.

These two quadrants form a register pair per output, and every released
word, in any state, is turned by the pair as it stands at the start of its
release. A LOCKED release w moves the pair from (pilot w-1, pilot w) to
(pilot w, pilot w+1). A sync release loads (r_p, r_p) at its end, so the
sync word itself is turned by the pair from before. A restart clears the
pair to (0, 0), and in every other release the pair holds, so after a lock
loss the erased words are turned by the last pair of the LOCKED state. The pilot
lane's erase bit is set if either region is erased. Then the outputs are
swapped if the swap is set: ``pil_x`` carries equalizer output Y and
``pil_y`` output X. Like the quadrant pair, the swap set by a sync applies
from the next release, and a restart clears it at the end of the first
release after its pulse.

All bits of ``pil_erase`` are set if S is not LOCKED, if word w has
``CRX_WFLAG_LOS`` or ``CRX_WFLAG_SAT`` set or either outlier flag, or if d
is nonzero and word w-1 has any of these. A confirmed slip thus erases 20
data symbols and a disagreement 40 (of each polarization).

Feedback
--------

Feedback for released word w concerns raw word w of each equalizer output
p, whose pilot is aligned pilot k = w + wrap_p.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``pil_fb_lane_p``
     - l_p
   * - ``pil_fb_quad_p``
     - Quadrant of output p at pilot k if S is LOCKED, else 0
   * - ``pil_fb_pilot_p``
     - Predicted bits of pilot k if S is LOCKED, else 0. Bit 0 is b_I and
       bit 1 is b_Q
   * - ``pil_fb_dd_p``
     - S is LOCKED, regions k and k+1 are not erased by the rules of the
       section above, and word w has neither ``CRX_WFLAG_LOS`` nor
       ``CRX_WFLAG_SAT`` nor either outlier flag set (an outlier of one
       output clears the bit of both)

For k = w+1 the decision at pilot w+2 is not yet made. Region w+2 counts
as erased if the decision at pilot w+1 is a disagreement, or if pilot w+2
would not agree by the rules of section Tracking, with T taken after the
decision at pilot w+1. Pilot w+2 agrees when its rotation against that T is
0 and either it is valid, or the decision at pilot w+1 is an agreement or a
slip and pilot w+3 is valid with rotation 0 against that T. These pilots are all in
the delay line, and every other outcome of the pending decision erases the
region, so the rule is exact.

Events and status
-----------------

``pil_ev_flags`` is the flag field of word w. Every event bit is 0 outside
the state that produces it. Every event bit, ``pil_fb_quad_*``,
``pil_fb_pilot_*`` and ``pil_fb_dd_*`` are 0 while ``pil_ev_valid`` is low.

The status outputs change at the end of the release cycle of the word whose
events change them. A PILOT_STATUS read in that release cycle still shows
the values from before the word, and a read in a later cycle shows the new
ones. They hold:

.. list-table::
   :header-rows: 1

   * - Status
     - Value
     - Reset
   * - ``pil_lane_x``, ``pil_lane_y``
     - l_x, l_y of the last successful search
     - 0
   * - ``pil_skew``
     - d
     - 0
   * - ``pil_rot_x``, ``pil_rot_y``
     - Quadrant of each output at the last decision pilot, loaded at sync
     - 0
   * - ``pil_poly_x``, ``pil_poly_y``
     - Poly of each output at the last sync
     - 0
   * - ``pil_swap``
     - 1 if X holds poly 1 at the last sync
     - 0

A restart returns the lane result, the status, the quadrants and the polys
to their reset values at the end of the first release after the
``acq_restart`` pulse. That release (word w+1 for a restart decided at
word w) still uses the values from before the restart.

Local settings
--------------

The unit copies ``cfg_lane_margin`` and ``cfg_slip_confirm`` at every release
of a word whose tag is a multiple of CRX_COMMIT_WORDS, and that release
already uses the new copy. After the datapath reset the copy is m = 0 and
C = 2. A lane margin of 32 (best lane 1.5 times the second) suits 16QAM with
corner pilots. With C = 1 every valid pilot with a nonzero rotation is a
slip, and a weak pilot with a nonzero rotation is a disagreement.

Unit testbench
--------------

The unit testbench (``dv/crx/units/pilot/tb_crx_pilot.sv``) drives two copies
of the pilot unit, each with its own acquisition unit, from the same word
sequence. Copy A gets a word every cycle. Copy B gets random valid gaps and
a 12-cycle pause after a chosen word of every injected event, so each event
meets every position of the delay line. Every event, feedback value and
released word of B must equal that of A bit for bit.

The testbench builds the words itself: 16QAM data and PRBS pilots on the
grid of L, a noise of at most 6 codes per component, a pilot lane, a whole
symbol delay per equalizer output, a source polarization per output and a
quadrant per raw symbol. All expected values come from that stimulus:

* Every data symbol of a LOCKED word, erased or not, decides to the sent
  symbol turned by the channel quadrant minus the tracked quadrant of the
  pilot before its region, and so an unerased one to the sent symbol.
* Every erase bit equals the region rule applied to the injected slips and
  disturbed pilots, and flagged words are erased whole. A weak pilot with
  the predicted signs is expected to agree when the pilot after it is
  undisturbed and the pilot before it is undisturbed or a slip, and to
  disagree otherwise. A step whose confirming pilots include such a weak
  pilot is expected to be one slip at its first pilot. The scenarios never
  disturb the other output next to a weak pilot, where this rule would not
  be exact.
* One slip event per injected step at the pilot the step first reaches, one
  disagreement per disturbed pilot, and no other event.
* The feedback lane, quadrant, pilot bits and DD bit of each output.
* The acquisition state at every release and every one-cycle output,
  against a reference of the rules of the chapter "Acquisition control".
* The first LOCKED release at its exact word, and the release and output
  offsets of 1 and 2 cycles.
* In three scenarios the datapath reset is asserted between clock edges in
  the middle of traffic: every output is cleared before the next edge, no
  output is valid during the reset, and word 0 is sent in the first cycle
  after it. Every status output is checked at its reset value during each
  reset.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Contents
   * - steps
     - Quarter, half and three-quarter turns at each of the 21 symbol
       positions on X, Y or both, pilots turned by a quarter and pilots off
       the corners, weak pilots with the predicted signs alone, on both
       outputs at once and next to a turned pilot, an outlier, a saturated
       word, then a restart and a new lock
   * - swap_skew1_wrap
     - Swapped outputs, Y one symbol late with the pilot in lane 20, so the
       delayed pilot wraps into the next word, SLIP_CONFIRM 3, and a slip
       whose third confirming pilot is weak (one slip)
   * - skew2_confirm1
     - X two symbols late, pilot wrapping, SLIP_CONFIRM 1, a loss-of-signal
       word that drops lock at once
   * - swap_skew2
     - Swapped outputs two symbols apart, steps on Y only, one output
       locking eight pilots after the other
   * - singular
     - Both outputs on the X polarization, singularity, Y re-initialized by
       the testbench at the acquisition unit's request, then lock
   * - sample_slip
     - One symbol dropped after lock: no unerased symbol until the lock is
       lost, lock lost within the loss window, lock regained on the new lane
   * - timeouts
     - Random pilots on X: hold at the start, sync timeouts and one
       acquisition timeout
   * - wait_step
     - A quarter-turn step on X while X waits locked for Y: X unlocks and
       locks again in the new quadrant before the sync
   * - los_start
     - 300 loss-of-signal words from reset with ACQ_TIMEOUT 400: lock at its
       exact word without an acquisition timeout
   * - singular_reset_settings
     - The reset acquisition settings (CMA_WORDS 8192, ACQ_TIMEOUT 24576):
       a singularity after the first CMA phase, then the second CMA phase
       and lock, at its exact word, before the acquisition timeout. With
       ``+rx11_acq_timeout=16384`` the timeout comes first and the test fails
   * - skew3_fails
     - Outputs three symbols apart: every lane search fails
   * - random0, random1
     - Lane, skew, order and SLIP_CONFIRM drawn from the seed, then an event
       every 10 to 13 words: a step on X or on both outputs, a disturbed
       pilot, a saturated word or an outlier
   * - weak_confirm3
     - SLIP_CONFIRM 3 and LOSS_LIMIT 4, Y one symbol late with its pilot
       wrapping. Steps whose third confirming pilot is weak on X and on Y,
       a step whose second confirming pilot is weak, and a step without a
       weak pilot. Expected are 4 slips, no disagreement, 80 erased data
       symbols and no lock loss
   * - weak_confirm2
     - SLIP_CONFIRM 2 and LOSS_LIMIT 4. A step on X whose confirming pilot
       is weak and a pilot turned by a quarter 30 pilots later, the same
       step on Y, and a weak pilot two pilots after a step. Expected are 3
       slips, 1 disagreement, 100 erased data symbols and no lock loss
   * - weak_after_slip1
     - SLIP_CONFIRM 1 and LOSS_LIMIT 4, X two symbols late with its pilot
       wrapping. A weak pilot right after a step on X and on Y, and right
       after the slip back of a turned pilot. Expected are 4 slips, no
       disagreement, 80 erased data symbols and no lock loss
   * - weak_step_pilot
     - SLIP_CONFIRM 1 and LOSS_LIMIT 4. A step on X whose first pilot is
       weak with the turned signs, and a step on Y after a weak pilot with
       the predicted signs. Each gives a disagreement and a slip and erases
       two regions, so expected are 2 slips, 2 disagreements and 80 erased
       data symbols

The test passes with more than 150,000 checks and no error. With weak
confirming pilots and a weak pilot after a slip it was run with the
simulator on seeds 1 to 40 (881 weak pilots with the predicted signs, 120 of
them next to a disturbed pilot), with a random start state of the pilot
unit on seed 3 and of the acquisition unit on seed 4, and with Verilator
(``--binary --timing --assert``) on seeds 1 and 2. Every run passed. The
same testbench fails on the tracker before that change, with 507 errors on
seed 1: lock is lost in weak_confirm3 and weak_confirm2, and
weak_after_slip1 and swap_skew1_wrap each see 3 disagreements more than
expected. Line
coverage was last measured before the weak-pilot rule, when it left one
line of the five RTL files unreached over seeds 1 to 40: the negation of
-512, which the phase search never gives. The bound checkers
``imt_crx_pilot_checker`` and ``imt_crx_acq_checker`` run in it.

The testbench does not check the lane powers and the margin arithmetic
bit for bit (only the outcome on clear cases), nor words whose pilot lane
has moved after a sample slip. Those are left to the comparison with the
reference model.

