Design review
=============

The plan was reviewed before design by reviewers who worked concrete cases
through it, again later by a second review of the plan against the
requirements, a third time when the quality drop, the framer delay and the
erasure limit changed for release 1.0, a fourth time when the lane rule
for positions without reliability and the erasure column rule were added, and
a fifth time when the column rule moved to a depth of 2.
Each finding below holds for the plan as it stood. The fix is in
the design and in this specification, and the test or run named in the last
column fails without it. Tests are named as in ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - An encoder of one row per cycle falls 17.6 cycles behind per block, so
       tx_out gaps or tx_in_ready throttles below 90 words per block.
     - High
     - Two rows encoded per cycle, column encoders take two rows a cycle,
       parity rows pushed two at a time, a row FIFO of 12 rows.
     - ``tx`` (200 full-rate blocks, tx_out_valid every cycle, 90 words per
       block), ``top_long``
   * - DR2
     - A wholly erased or all-zero-LLR block decodes to the all-zero codeword
       and is reported clean with a zero payload.
     - High
     - Clean also needs the decoded alignment field and no low-confidence
       flag. A block is low-confidence when its mean is below FLOOR or its
       erased positions exceed ERASE_LIMIT.
     - ``top_review``, ``out``, ``cond``
   * - DR3
     - With LOCK_COUNT 1, a match inside a lock-lost block frames a second
       block on top of it, so two blocks share buffers and releases overlap.
     - High
     - Framed blocks never overlap. A lock reached inside a block frames from
       the next block on. Counts are at least 1. The block gap is asserted.
     - ``top_review``, ``framer``, framer checker ``a_block_gap``
   * - DR4
     - Hard decisions taken from the conditioned value make erased negative
       LLRs decide 0, so the corrected count exceeds the distance from the
       input hard decisions.
     - Medium
     - C keeps the raw input sign with a zero magnitude, and h is that sign.
     - ``top_review``, ``cond``
   * - DR5
     - presetn alone in mid-block changed the gain and tables asynchronously
       and partway through a block.
     - Medium
     - Every setting is sampled once per block at its start cycle, and each
       reset is synchronized on both edges.
     - ``top_review``, ``top_resets``, ``regs``
   * - DR6
     - The release delay had no upper bound, so block b+2's readout could
       overwrite the output-buffer slot that block b still streams.
     - Medium
     - Both bounds derived (304 to 323 cycles), L_REL = 316, each bound and
       the slot reuse asserted.
     - ``iter_ctl`` (all 32 phases of the slot grid), schedule checker
       ``a_obuf_reuse``
   * - DR7
     - A 2,000-block run and a full competitor search could exceed the
       simulation budget.
     - Medium
     - Long runs use a clean channel and compare payloads. The model searches
       competitors at the at most 20 positions where candidates differ.
     - ``make test``, which prints the cycles per second of every top-level
       run, and the CI time in the README
   * - DR8
     - The working blocks and the SISO are far past one layout run.
     - Medium
     - Full-design synthesis and timing. Layout unit by unit, with one SISO
       lane and one working-block bank as modules of their own.
     - ``make synth`` and ``make pnr``, which the requirements place outside
       CI
   * - R2-1
     - An all-zero payload makes column-parity rows 120, 124 and 127 copy
       row 0, so the framer can lock on a parity row and never leave it.
     - High
     - Quality drop: FAIL_LIMIT released blocks of the current lock with a
       matching marker drop lock, and the hunt restarts at the next match
       after the rejected block's start. Which blocks count was changed by
       R3-1.
     - ``top_zero_rows0`` to ``top_zero_rows7`` (all 128 rows at LLR
       magnitude 15), ``top_zero_mag4`` (every ninth row at magnitude 4),
       ``framer``
   * - R2-2
     - A framer already hunting kept the alignment word it captured, so a
       word programmed after power-up was never found.
     - High
     - While not locked the framer takes the register values in every
       evaluation, and a write to ALIGN or FRAMER clears its candidate.
     - ``top_review2``, ``framer``
   * - R2-3
     - One transmit underrun shifted every later payload word by one slot,
       and the receiver reported the shifted blocks clean.
     - High
     - New input tx_in_sob. After an underrun, a sync error or a reset the
       transmitter sends zeros and discards words until a word with
       tx_in_sob, which it holds for slot 0 of the next block.
     - ``tx``, ``top_review2``
   * - D1
     - A framer marker split across two words by a long valid gap is found
       only after the block's first word has left the fixed delay line.
     - Low
     - Such a block is not framed when it is the one that completes the lock
       (the words are more than FRM_SPLIT_MAX cycles apart), and framing
       starts with the next block. Locked framing does not depend on it.
     - ``framer``
   * - R3-1
     - Near the decoder's threshold most blocks are uncorrectable, so four in
       a row at the true phase dropped lock under the rule of R2-1, which
       counted uncorrectable or alignment-failing blocks, and the blocks
       arriving during the relock were lost.
     - High
     - Only blocks whose decoded alignment field is more than FAIL_DIST bits
       off the alignment word count. An uncorrectable block at the true phase
       keeps its field, because its marker matched before decoding.
     - ``make pycheck`` (margin at the true phase from 3.4 dB), ``top_fail_dist``,
       ``top_fail_off``, ``top_ber`` at the default settings (``make
       accuracy-rtl``)
   * - R3-2
     - With FAIL_DIST at 16, the wrong phase of a clean all-zero payload at
       LLR magnitude 4 decodes only 6 bits off the default word and is never
       left.
     - High
     - FAIL_DIST resets to 4. The default word's wrong phases decode 6 to 32
       bits off at every LLR magnitude from 2 to 15.
     - ``make pycheck``, ``top_zero_mag4``, ``top_zero_rows0`` to
       ``top_zero_rows7``
   * - R3-3
     - Several erasure bursts that erase 4 rows at 4 common columns can hold a
       weight-16 codeword, and the block was released clean with 16 wrong
       bits, because its 420 erased positions were far below ERASE_LIMIT.
     - High
     - ERASE_LIMIT resets to 280, the most that one 256-bit burst can erase,
       so more erasure than the target makes the block low-confidence. A
       smaller ambiguous set is closed by R4-2.
     - ``top_random_long``
   * - R3-4
     - The framer's block marks moved one cycle later to meet 400 MHz, which
       moves every internal schedule term against the release cycle.
     - Medium
     - The framer delay is 9 cycles. L_REL stays 316 from the last bit,
       inside the bounds, which move to T - A of 17 to 48.
     - ``top_latency``, ``iter_ctl``, schedule checker ``a_obuf_reuse``
   * - R3-5
     - With LOCK_COUNT 1, a quality drop that relocks at once leaves a block
       unframed when its start falls in the word before the relock.
     - Medium
     - The candidate always lies inside the block that the drop flags, so its
       block cannot be framed without overlap. The specification now says so,
       and framing restarts one block after the candidate. The work on this
       case found that a FRAMER write in the word of a drop kept the shadow
       candidate from being taken, which is fixed.
     - ``top_relock``, ``framer`` (with the deliberate test bugs B01 and B02
       of ``make mutants``)
   * - R4-1
     - Pass tables far above their reset values with one erasure burst. The
       row pass gave the full beta to every position of a wiped line that
       had no competitor, in the direction of an arbitrary decision, and the
       block converged to a wrong codeword reported clean (up to 22 of 40
       blocks with flat tables of alpha_m x beta_m 160 or more).
     - High
     - A position without a competitor and with reliability 0 gets W = 0, so
       the wiped positions stay at 0 until the column passes fill them in.
     - ``make pycheck`` (table margin), ``top_tables``, ``top_random_long``,
       ``siso``
   * - R4-2
     - Several erasure bursts, together under ERASE_LIMIT, erase 4 rows at 4
       common columns and cover a weight-16 codeword. The block can be
       decoded to the wrong codeword and reported clean.
     - High
     - A block with at least 4 columns holding 4 or more erased positions
       each is low-confidence. Every erasure pattern that can hold a codeword
       of any weight sets this rule.
     - ``top_erase_cols``, ``cond``
   * - R4-3
     - The column rule also flags blocks whose erasures hold no codeword, for
       example two whole rows and 4 columns of a third row plus 20 positions
       of a fourth row, which decode correctly.
     - Low
     - None. An exact test needs the rank of the erased positions over GF(2),
       which is far larger than the counters. The specification states that
       the rule is a necessary condition only.
     - ``cond``, ``top_erase_cols``
   * - R4-4
     - A noisy block (5.25 dB) with one erasure burst of 252 bits, whose
       erase flags wipe rows 120 and 121, and 4 weak wrong signs on a
       rectangle of rows 1 and 112 at columns 29 and 46. Every column holds 2
       erased positions, so the column code can only detect an error, and the
       iterations settle on the weight-16 codeword on rows 1, 34, 112 and 121
       at columns 13, 29, 46 and 91, reported clean. The channel favours the
       sent block.
     - High
     - A column is erasure-full at 2 erased positions instead of 4, so a
       block with 4 such columns is low-confidence. Every single run of more
       than 131 positions sets the rule, two wiped rows included. The block
       is still decoded to the neighbour, but it is no longer reported clean.
     - ``top_two_rows`` (the recorded block), ``top_erase_cols``, ``cond``
   * - R5-1
     - The tests that keep their own expectation of the column rule
       (``cond``, ``top_erasure``, ``top_erase_cols`` and ``top_tables``)
       still counted erasure-full columns at depth 4 or required every block
       with one burst to be clean, and failed on the depth-2 rule, with the
       design and the model agreeing on every status.
     - High
     - Each test derives its expectation from the depth-2 rule. The
       conditioner testbench plans exactly 4 and 3 erasure-full columns and
       runs of 131 and 132 positions cut by the block edges, and
       ``top_erase_cols`` has kinds at both limits.
     - ``cond``, ``top_erasure``, ``top_erase_cols``, ``top_tables``
   * - R5-2
     - An otherwise clean block with one burst of 7 or more erase flags (more
       than 131 erased positions, up to 280) is decoded exactly but reported
       low-confidence, so the target of zero output errors for one burst of
       up to 256 bits holds for the payload but no longer for the clean bit.
     - Medium
     - None in the design. A burst that wipes two rows is the case of R4-4,
       so any rule that looks at the erasures alone must flag it on a clean
       channel too. The interface specification states the outcome, and
       ``top_erasure`` checks the exact payload of every block and the clean
       bit against the rules (with R5-4, bursts up to 99 positions are
       clean).
     - ``top_erasure``
   * - R5-3
     - The test plan, the known-issues list and finding R4-4 still described
       the depth-4 rule and the open two-row case.
     - Low
     - Documents brought to the depth-2 rule, ``top_random_long`` taken off
       the known failures.
     - ``top_random_long`` (simulator and the Verilator draw of
       ``make coverage``)
   * - R5-4
     - A noisy block (4.5 dB) with one erasure run of 100 to 131 positions,
       which no rule flags at an ERASE_LIMIT of 280, is decoded to a
       weight-16 neighbour and reported clean in 7 of 30,000 blocks (runs of
       exactly 120: 10 of 30,000), while 30,000 blocks without erasures gave
       none.
     - Medium
     - ERASE_LIMIT resets to 99, so one burst of 5 or more whole erase flags
       is low-confidence. Shorter runs still raise the rate of wrong and
       clean blocks in noise (1 or 2 in 20,000 for runs of 60 and 80 at
       4.5 dB), which the interface specification states with the setting
       that trades it.
     - ``top_erasure`` (three blocks of exactly 100 erased positions),
       ``make erasure-trial`` (outside CI)

Coherent receiver
-----------------

The receiver's plan was reviewed before design against the requirements,
the FEC plan and the receiver plan, across ordinary operation, limits and
mode changes, and budgets. Each finding below holds for the receiver plan as
it stood, and its fix is in the design and the receiver chapters.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RX1
     - A confirmed slip was corrected both in the pilot unit and in the phase
       search's unwrap. With SLIP_CONFIRM 2 and gap-free input the phase
       search had unwrapped three more words in the slipped quadrant before
       the correction, with a pause after the slipped word none, so the
       corrected words disagreed, confirmed false slips, and the outcome
       depended on valid gaps.
     - High
     - The quadrant is tracked in the pilot unit alone and the unwrap is never
       corrected from outside. The frequency slope and the decision-directed
       error add the tracked quadrant of the same word.
     - ``crx_top_slip`` (a 50 degree step at a word boundary forces a
       quadrant slip, run gap-free and with a pause after the slipped word:
       identical outputs, one confirmed slip each), ``crx_pilot``
   * - RX2
     - A quarter-turn channel step inside a word left the symbols after it
       unerased in the wrong quadrant, because the pilot before the step
       agreed and the phase search repeats every quarter turn.
     - High
     - Decisions are made on regions between consecutive pilots through a
       four-word delay line. A region leaves unerased only if the pilots on
       both its sides agree, a confirmed slip erases the one region before
       its first pilot, an unconfirmed disagreement the regions on both
       sides.
     - ``crx_top_step`` (steps at symbol positions across the word, no
       unerased symbol in a wrong quadrant, at most 180 lanes erased a
       step), ``crx_pilot`` (every symbol position and delay-line position)
   * - RX3
     - The frequency loop could walk to the NCO limit during loss of signal
       or at a polarization state whose fourth powers cancel, and jam there
       against a signal returning at -500 MHz.
     - High
     - The integrator holds on loss of signal and below a detector magnitude
       threshold, FREQ_INIT is reloaded on ACQ_TIMEOUT and restart, and the
       increment saturates at 1/8 cycle per symbol.
     - ``crx_top_los_return`` (8,000 words of loss of signal, then the
       signal at -500 MHz), ``crx_top_pol_cancel``, ``crx_nco``
   * - RX4
     - One pilot lane was assumed for both outputs, but the adaptation can
       converge with X and Y a symbol apart at a DGD of a quarter symbol on
       the principal states, so the lane search failed forever.
     - High
     - Lane search and PRBS sync per output, and the earlier output delayed
       by up to two symbols so both pilots share one lane.
     - ``crx_top_acquire_principal`` (DGD 30 ps on the principal states),
       ``crx_pilot`` (outputs one and two symbols apart)
   * - RX5
     - Random pilots confirm a false slip in about 3 of 16 word pairs, so
       after a sample slip or during loss of signal rotated data left
       unerased until disagreements alone reached LOSS_LIMIT.
     - Medium
     - Confirmed slips count toward LOSS_LIMIT, and loss of signal erases
       whole words at once.
     - ``crx_top_sample_slip``, ``crx_top_los_return``, ``crx_pilot``
   * - RX6
     - The penalty budget is tight: the phase search costs about 0.16 dB at
       200 kHz, and corner pilots counted in Es would cost as much again.
     - Low
     - Es/N0 is per data symbol with pilots excluded, and the phase search's
       share of the budget is stated.
     - ``make crx-accuracy`` (outside CI; chapter "Receiver accuracy" says
       what it has measured)
   * - RX7
     - A frequency slope taken as the difference of the 7-bit index over 64
       words aliases at 6.25 MHz.
     - Low
     - The slope sums per-word differences.
     - ``crx_nco`` (a residual offset of 10 MHz removed by the slope term)
   * - RX8
     - A host tap load and an adaptation update could meet on one tap at one
       commit word with no stated winner.
     - Low
     - Tap loads are accepted only while the taps are frozen, and refused
       with pslverr otherwise.
     - ``crx_top_tap_load`` (a refused load outside freeze, a load inside it
       read back exactly), ``crx_regs``
