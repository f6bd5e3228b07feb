Design review
=============

The plan was reviewed before design by reviewers who worked concrete cases
through it, again later by a second review of the plan against the
requirements, a third time when the quality drop, the framer delay and the
erasure limit changed for release 1.0, a fourth time when the lane rule
for positions without reliability and the erasure column rule were added, and
a fifth time when the column rule moved to a depth of 2, and a sixth
time when the quality drop took the rival rule and the port budgets of the
unit layouts were made to compose.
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
       R3-1 and again by R6-1.
     - ``top_zero_rows0`` to ``top_zero_rows7`` (all 128 rows at LLR
       magnitude 15), ``top_zero_vary0`` to ``top_zero_vary7`` (all 128 rows
       at magnitudes drawn per position), ``top_zero_mag4`` (every ninth row
       at magnitude 4), ``framer``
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
       keeps its field, because its marker matched before decoding. R6-1
       counts uncorrectable blocks again, but only those with a rival, which
       a random payload at the true phase gives in about 4.5e-6 of the
       blocks.
     - ``make pycheck`` (margin at the true phase from 3.4 dB), ``top_fail_dist``,
       ``top_fail_off``, ``top_noisy_hold``, ``top_ber`` at the default
       settings (``make accuracy-rtl``)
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
   * - R6-1
     - A wrong phase that keeps its decoded alignment field within FAIL_DIST
       is never left. An all-zero payload with LLR magnitudes drawn per
       position locks at parity row 120, 124 or 127 and decodes 0 to 8 bits
       off, every block uncorrectable. A payload with a copy of the alignment
       word at one place in every block locks at the copies from acquisition
       and after a loss of lock, and decodes 0 to 5 bits off. No sent payload
       comes out.
     - High
     - While locked, the framer also evaluates every position that is not a
       grid marker, and a block has a rival when one matched since the
       previous marker check of the lock. The drop counts blocks with a
       rival that are uncorrectable or more than FAIL_DIST bits off. At a
       wrong phase the true marker is a rival in every block.
     - ``top_zero_vary0`` to ``top_zero_vary7``, ``top_copy_acquire``,
       ``top_copy_relock``, ``top_noisy_hold``, ``framer``, ``make pycheck``
       (drop margins), ``make accuracy-rtl`` (no drop, every framed block
       out)
   * - R6-2
     - A copy of the alignment word at row 8, column 0 of an otherwise
       all-zero payload makes the phase of row 127 an exact codeword that
       carries the word in row 0. From most start rows the framer drops
       through the earlier phases and settles there, and every block is
       clean with 96 payload bits wrong.
     - High
     - None in the framer, because both framings of such a stream are valid
       blocks and no counting rule can tell them apart. A block-synchronous
       scrambler outside the marker would, at the cost of a new line format.
       The interface specification states the limit.
     - None, listed in the README's known issues
   * - R6-3
     - A copy of the alignment word over an otherwise all-zero payload can
       give up to 9 wrong phases, because each parity row copies row 0 or the
       copy's row, so the bound of one drop did not hold.
     - Low
     - The interface specification gives the bound of one drop for a copy
       with random data elsewhere only.
     - ``top_copy_acquire``, ``top_copy_relock`` (copies over random data)
   * - R6-4
     - Every payload whose period divides 120 bits (all zeros, all ones,
       0x55 fill) copies row 0 into parity rows 120, 124 and 127, so the
       true phase has a rival in every block and FAIL_LIMIT uncorrectable
       blocks in a row drop it near the decoder's threshold, as under the
       rule of R2-1.
     - Medium
     - None in the design, because such a stream matches at the true and the
       wrong phases alike and decoding is the only evidence. The interface
       specification names the payload class and gives the rate.
     - ``make pycheck`` (all-zero payload at the true phase: 26 drops in 200
       blocks at 4.0 dB, none at 4.2 dB)
   * - R6-5
     - The unit layouts took 30% of the period as the external delay of every
       port, which left each unit 68% of the period on its side, so two
       units that each met it could use 136% between two registers. Outputs
       promised 25 ps of hold while inputs assumed 50 ps. A combinational
       path through a unit cannot meet any uniform external delay above half
       the period at both ends.
     - High
     - Every port takes 70% of the period by default, so each side keeps
       700 ps and the wire 1,050 ps. Connections that a uniform budget
       cannot time (bare-register drivers, paths through the registers, the
       transmitter and a bank, the APB response) get their own shares from
       one table in the constraints, each adding up to the period less the
       setup uncertainty and a stated wire. Outputs hold for 50 ps plus the
       hold uncertainty, which every input assumes.
     - ``make pnr`` (every unit at both corners)
   * - R6-6
     - Hold composes only while the reference registers of two connected
       units are clocked within 20 ps of each other. Clock insertion was
       about 81 to 96 ps in the registers, 113 to 137 ps in the iteration
       controller and 264 to 297 ps in a SISO lane, so a lane's inputs from
       the iteration controller's ``siso_in_*`` registers can miss hold by
       more than 100 ps when the clock reaches every unit at the same time.
     - Medium
     - Not fixed. It needs one clock latency target for every unit and a
       hold check of the assembled design, which no run here makes. Listed
       in the README's known issues.
     - None

Coherent receiver
-----------------

The receiver's plan was reviewed before design against the requirements,
the FEC plan and the receiver plan, across ordinary operation, limits and
mode changes, and budgets (RX1 to RX8). The receiver as built was reviewed
again in the same way, because its specification differs from the plan in
the register commits at 64-word boundaries, the frequency loop steering by
the phase slope alone in lock with a faster detector gain before it, pilot
corners accepted from 1.5 L, CMA_WORDS 8192, and loss-of-signal words left
out of the CMA count (RX9 to RX16). Four later changes were reviewed the
same way: the register reset that reaches the settings only through a
commit, ``crx_lock`` delayed to the output words, weak pilots that agree
between valid ones, and the deeper frequency detector (RX17 to RX19). The
frequency detector's full gain counted over updates made with the signal
present came after that review and was read, but not worked through case
by case. Each finding holds for the plan or the specification as it stood.
Where the fix column says so, the fix is not made yet and the finding stands
in the README's known issues.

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
     - ``make pycheck`` (``crx-phase-share``: the float model with the
       phase search and with the ideal phase on one channel at 200 kHz,
       penalty within 0.5 dB, share 0.21 dB against the plan's 0.16 dB) and
       ``make test`` (``crx_top_ber``, the RTL's point at 14.5 dB); the full
       curves in ``make crx-accuracy`` and ``make crx-accuracy-rtl``, outside
       CI (chapter "Receiver accuracy", sections "Phase search share" and
       "Fixed-point receiver")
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
   * - RX9
     - An output that reaches its PRBS lock first stops checking its pilots
       while it waits for the other output, and the sync release loads its
       quadrant from the rotation it locked with and counts pilots w and w+1
       as agreeing. With the pilot in lane 5, output X locks first, output
       Y's pilots 326 to 329 are turned by a quarter so that the sync comes
       only at the release of word 347, and a quarter-turn channel step on X
       in word 338 falls in the wait. The sync loads X's quadrant as it was
       before the step, the first LOCKED release confirms the slip at pilot
       349, after the sync pair, and lanes 0 to 4 of X in word 348 (region
       348) leave unerased in the wrong quadrant. With the pilot in lane 20
       this is 20 data symbols.
     - High
     - A locked output keeps comparing each pilot with its generator under
       its rotation while it waits, and a miss clears its lock and run, so
       it must lock again. The sync pair is then checked for both outputs.
     - ``crx_pilot`` (scenario wait_step: the reviewer's case, five unerased
       symbols in a wrong quadrant before the fix, none after it), and
       ``crx_top_wait_step`` and ``crx_top_wait_step_both`` at the top
       level (a quarter turn on X, or on both polarizations, while X waits
       locked for Y: X unlocked by the step and relocked before the sync,
       no unerased symbol in a wrong quadrant, every word equal to the
       model)
   * - RX10
     - Three changes of the chapters reached the RTL but not the reference
       model: pilot corners from 1.5 L (the model still takes 2 L), the
       detector shift raised by two after 32 intervals from a reload (the
       model keeps FREQ_GAIN), and loss-of-signal words left out of the CMA
       count (the model counts them). From the first locked word the model
       and the design disagree: ``crx_top_static`` seed 1, which passed on
       the merge 99665d3, now fails with 453 mismatched words, and
       ``crx_top_freq`` seed 1 with 1,535 and PILOT_STATUS, FREQ and NOISE
       reads that differ.
     - High
     - The model's pilot validity, detector shift and CMA count follow the
       chapters. With these three changes made in a copy of the model,
       ``crx_top_static``, ``crx_top_freq``, ``crx_top_los_return``,
       ``crx_top_cross``, ``crx_top_gaps``, ``crx_top_resets`` and
       ``crx_top_sample_slip`` seed 1 and ``crx_top_step`` seeds 2 and 5
       pass with no mismatched word.
     - Every ``crx_top_*`` test, each comparing every output word and
       register read with the model
   * - RX11
     - After a singularity the receiver returns to CMA for CMA_WORDS
       releases, but the acquisition count is not cleared, so the Y-from-X
       taps never reach a lane search with the reset values. From reset the
       singularity comes at the release of word 8,507 (8,192 + 296 + 4 +
       16 - 1), the new CMA would end with word 16,699, and the acquisition
       count reaches ACQ_TIMEOUT (16,384) first, at word 16,383. The timeout
       initializes every tap, which discards the Y-from-X taps, and on a
       channel where CMA from the
       initial taps converges to the singular solution the cycle repeats
       every 16,384 words and the receiver never locks. The fault holds
       whenever ACQ_TIMEOUT is below 2 CMA_WORDS + 632, the fastest lock
       after a singularity.
     - High
     - The reset value of ACQ_TIMEOUT is at least 2 CMA_WORDS + 632 +
       SYNC_TIMEOUT (18,040 with the other reset values), for example
       24,576, which still meets the 40,000-word acquisition target after
       one timeout, and the registers chapter states this bound.
     - Reset value raised to 24,576, bound stated in the registers chapter.
       The reviewer's run: the pilot unit testbench's singular scenario
       with the reset values
       of CMA_WORDS, SYNC_TIMEOUT and ACQ_TIMEOUT, and the initial taps
       giving the singular outputs again after a full re-initialization:
       singularity at the release of word 8,507, acquisition timeout at
       16,383, a second singularity at 24,891, no lock in 26,000 words, and
       the testbench's own reading of the acquisition rules equal to the
       RTL at every release. ``crx_pilot`` (scenario
       singular_reset_settings, which fails with ACQ_TIMEOUT 16,384) shows
       it, and ``crx_top_singular`` reaches a singularity at the top level
       from singular taps loaded while frozen: singularity at the release
       of word 8,507, Y taps re-initialized from X, lock at word 17,053 on
       both polynomials, every word, tap and counter equal to the model.
       No channel state is known that drives CMA from the initialized taps
       into a singularity, so the repeated timeout itself is shown in the
       pilot unit testbench only
   * - RX12
     - The CMA count leaves loss-of-signal words out, but the acquisition
       count that ACQ_TIMEOUT (16,384) compares with still counts them. With
       8,000 words of loss of signal from reset, CMA ends with the release
       of word 16,191, and the lane search is 192 releases in when the
       acquisition count reaches 16,384 at word 16,383. The timeout
       initializes every tap and reloads FREQ_INIT, and the receiver
       acquires again from the start. Any loss of signal after which fewer
       than about 8,500 releases remain before the acquisition count
       reaches ACQ_TIMEOUT has the same outcome.
     - Medium
     - The acquisition count holds on loss-of-signal releases, as the CMA
       count does, so a timeout measures only time with signal.
     - ``crx_pilot`` (scenario los_start: 300 loss-of-signal words from
       reset with ACQ_TIMEOUT 400, a timeout before the fix, lock at its
       exact word after it), and ``crx_top_los_return`` seed 1: before the
       fix the first locked output word was 24,892
       (16,384 + 8,192 + 296 + 20), the design and the corrected model in
       agreement. With the acquisition count held on loss-of-signal releases
       in a copy of the acquisition unit and its model class, the same run
       locks at word 16,508 (8,000 + 8,192 + 296 + 20) and holds lock. The
       test passes its 48,000-word limit either way, so the limit should
       become 16,508 words plus the margin of the lock bound
   * - RX13
     - presetn sets the committed settings to their reset values at once, in
       the middle of a commit interval, while each unit takes its own copy
       at word 64n in its own stage, so the outcome depends on cycles and
       not only on words. With LLR_GAIN 32 committed for words 64n onwards
       and presetn in the cycle that accepts word 64n+20, gap-free input
       gives words 64n to 64n+63 LLR_GAIN 16 (the demapper copies after the
       reset), while a 20-cycle gap after word 64n+10 gives them 32, against
       the interface chapter's rule that valid gaps never change an output
       value. A tap load committed at 64n with presetn in cycle a+30 (a the
       acceptance of word 64n, the adaptation's copy in cycle a+29) loads
       the reset staging values, the identity taps, at word 64n+46, although
       the adaptation chapter says that cfg_tap_values still holds the value
       of the same commit then.
     - Medium
     - presetn resets the pending settings, staged taps and pending
       commands. The committed copy is reset with the datapath only and
       takes the reset values at the next commit edge, like a write, so
       every unit changes settings at one word and a committed tap load
       uses the staging values committed with it. The registers chapter
       gives the outcome of every item and the commit word of the reset
       values.
     - ``crx_regs`` (presetn at random cycles against random word gaps,
       with gap-free input and a commit edge at each edge from the one
       before presetn is sampled low to the second after the reset
       begins, and during a committed tap load with new staging values
       pending; every cycle and every word checked against the commit word
       of the reset values, and an access in the first cycle after the
       reset; the same testbench fails on the RTL before the fix), and the
       bound checker's commit assertions, which now run through presetn.
       At the top level, ``crx_top_preset`` puts presetn at interval words
       4, 22 and 44 after an LLR_GAIN change and between the adaptation's
       copy and the load word of a committed tap load, with a twin
       receiver fed with random gaps: every word and read equal to the
       model and between the twins, the taps read back as staged (it fails
       on the RTL before the fix)
   * - RX14
     - The locked frequency loop has a loop gain of K = 2.62 / 2^SLOPE_GAIN
       and applies the update of interval k from interval k+2, so the
       residual obeys x(k+2) = x(k+1) - K x(k), which is stable only for
       K < 1. SLOPE_GAIN 0 and 1 (K 2.62 and 1.31) are accepted by the
       register but make the residual grow by a factor of about 1.6 and 1.14
       per interval until the phase search slips and lock is lost.
     - Low
     - A SLOPE_GAIN written as 0 or 1 is stored as 2 and reads back as 2.
       The registers chapter gives the stable range, 2 to 15, with its
       reason.
     - ``crx_regs`` (every SLOPE_GAIN value written and read back, and
       committed), and the bound checker's range assertion on the
       committed SLOPE_GAIN. The reviewer's run: ``crx_top_freq`` seed 1
       with FREQ_LOOP 0x00400013: lock at word 8,544, lost at 9,470, the
       model in agreement. With 0x00400003 lock is lost at 8,864. With
       0x00400023 and the reset value 0x00400043 lock holds to the end of
       the run. ``crx_top_slope_min`` writes 0x00400003 and 0x00400013: both
       read back with SLOPE_GAIN 2 and lock holds (it fails on the RTL
       before the fix)
   * - RX15
     - The interface chapter states the commit rule in port terms (a write
       commits at the first multiple of 64 whose predecessor was accepted
       after the write's access phase), but the commit edge is the one at
       which the input unit presents word 64m-1, three cycles after the port
       accepts it. Word 63 accepted at the port in cycle a and a write in
       cycle a, a+1 or a+2: the interface gives word 128, the registers
       chapter and the RTL give word 64. A write one cycle after word 0 was
       accepted applies to word 0 by the registers chapter, which the
       interface does not say.
     - Low
     - The interface chapter now gives the rule from the input unit's word,
       as the registers chapter does.
     - ``crx_regs`` (every commit edge checked against in_valid and in_tag),
       and ``crx_top_commit_edges`` (writes in cycles a-1 to a+3 around the
       acceptance of word 0 and of word 63, each commit word equal to the
       model and to the rule)
   * - RX16
     - The interface and registers chapters give ``irq`` as the OR of
       IRQ_STATUS and IRQ_MASK. Read literally, IRQ_MASK 0x01 with no event
       raises ``irq``. The RTL raises it only for a status bit whose mask
       bit is set, which is what the rest of the registers chapter assumes.
     - Low
     - Both chapters give ``irq`` as the OR over the bits of IRQ_STATUS
       and IRQ_MASK combined bit by bit with AND.
     - ``crx_regs`` (its checker asserts that irq is the OR of IRQ_STATUS
       and IRQ_MASK bit by bit)
   * - RX17
     - A weak pilot never confirms a slip, so a step whose confirming pilots
       include a weak one is taken as a run of disagreements. Pilot lane 5,
       a quarter turn on output X from pilot 400 on, pilot 402 at the inner
       level with the turned signs, SLIP_CONFIRM 3 and LOSS_LIMIT 4: pilots
       400, 401 and 402 disagree and the slip is confirmed at 403, four
       event words in the loss window, so lock is lost and the receiver
       acquires again from CMA. With the reset values (SLIP_CONFIRM 2) and
       pilot 401 weak, one step gives three event words and erases three
       regions (480 lanes), and one turned pilot at 430 then drops lock,
       which the same run without the weak pilot keeps. A weak pilot just
       before the step erases two regions. Each case exceeds the target of
       at most 180 erased lanes per slip, and no symbol in a wrong quadrant
       leaves unerased. With about 8e-4 weak pilots per pilot and output at
       15 dB (chapter "Receiver accuracy"), a step on both outputs meets a
       weak step or confirming pilot about once in 300 at SLIP_CONFIRM 2.
     - Medium
     - Fixed. A weak pilot with the slip's rotation confirms it when the
       pilot after it is valid with the same rotation, so the tracker reads
       pilot w+4 for a weak third confirming pilot at SLIP_CONFIRM 3. The
       step then gives one slip and one erased region. Not fixed: a weak
       pilot at the step pilot itself or just before it still gives a
       disagreement and the slip, two regions (320 lanes), because a weak
       pilot is never a slip.
     - ``crx_pilot`` scenarios weak_confirm3 (the case above and the same
       on the wrapping output: 4 slips, no disagreement, 20 data symbols
       and 160 lanes per slip, lock kept) and weak_confirm2 (pilot 401 weak
       and the turned pilot at 430: 1 slip and 1 disagreement for that
       step, lock kept), seeds 1 to 40. Both fail on the tracker before the
       fix (lock lost, 3 disagreements each). Scenario weak_step_pilot
       expects the two regions of the unfixed cases. The model follows the
       rule: ``crx_model_selftest`` works 18 step cases with weak pilots at
       pilots 399 to 403 by hand from the chapter, and ``crx_pilot_model``
       compares the pilot unit with the model on 14 of them, every event,
       feedback value and erase bit
   * - RX18
     - At SLIP_CONFIRM 1 a weak pilot right after a confirmed slip is a
       disagreement, because the weak-pilot rule asks for an agreement at
       the pilot before it. Pilot 400 valid and turned by a quarter (the slip
       is confirmed there), pilot 401 weak with the predicted signs of the
       new quadrant, pilot 402 valid and agreeing: regions 401 and 402 are
       erased as well, 60 data symbols and two event words for one slip,
       while the same weak pilot between two agreeing valid pilots is
       accepted.
     - Low
     - Fixed. A slip at pilot w counts as an agreement for the weak-pilot
       rule at pilot w+1, since pilot w is valid and agrees with the new
       quadrant. The DD feedback for region w+2 uses the same rule.
     - ``crx_pilot`` scenario weak_after_slip1 (pilot 401 weak after the
       slip at 400, also on the wrapping output and after a slip back: 4
       slips, no disagreement, 80 erased data symbols), seeds 1 to 40. It
       fails on the tracker before the fix (3 disagreements)
   * - RX19
     - The pilot chapter gives two outcomes for a turned weak pilot at
       SLIP_CONFIRM 1. Section Tracking makes a weak pilot a disagreement
       also with C = 1, and section Local settings says that with C = 1
       every disagreement is a slip. With a quarter turn from pilot 400 and
       pilot 400 weak with the turned signs, the RTL gives a disagreement at
       400 and a slip at 401 (40 data symbols, one DISAGREE and one SLIPS
       count), while the second sentence gives one slip at 400 (20
       symbols).
     - Low
     - Fixed in the chapter. Section Local settings now says that with
       C = 1 every valid pilot with a nonzero rotation is a slip and a weak
       one a disagreement, as section Tracking does. The RTL already
       behaved so.
     - ``crx_pilot`` scenario weak_step_pilot (the case above: a
       disagreement, then the slip at the next pilot)

The register reset, ``crx_lock`` and the deeper detector gave no finding.
The register reset was worked through with the tag-63 edge in the cycle
before, in and after the one in which the pending copy takes its reset
values, during a committed tap load, and with TAP_LOAD written after the
reset while the committed FREEZE is still 1. In each case every unit changes
settings at one word. ``crx_lock`` is the state in which the word on
``crx_out`` was released, because the demapper has a fixed latency, so the
word that drops lock leaves with it high and the sync word with it low. In
``crx_top_sample_slip`` seed 1 with the delayed ``crx_lock``, lock is lost
at word 8,789 and every word that leaves while ``crx_lock`` is low is erased
whole. The update of detector interval k is registered two cycles before
word 64(k+2) enters the frequency unit with gap-free input, the least
margin, measured at the first interval after the datapath reset in the
frequency unit testbench and at the top level. Valid gaps only widen it,
because the update needs no word beyond the fifth after the interval.
