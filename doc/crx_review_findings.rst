Receiver review findings
========================

The receiver as built differs from its reviewed plan in several places:
register commits at 64-word boundaries, a frequency loop that steers by the
phase slope alone in intervals released wholly in lock with a detector gain
of 1/8 for 32 intervals after a reload, pilot corners accepted from 1.5 L,
CMA_WORDS 8192, loss-of-signal words left out of the CMA count, the lane
search's timing, the region and slip rules, and the adaptation's word delays
with its Y-from-X re-initialization. These changes and the receiver chapters
were reviewed against the requirements and the receiver plan in the same way
as the plan, on the integration merge ace8c33. The rows below continue the
receiver table of the design review. Each failing case was worked through on
the chapters, and where the row names a run, that run was made on the merge
with the simulator at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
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
     - The pilot unit testbench with the scenario above added (five unerased
       symbols in a wrong quadrant on the merge, none after the fix), and
       ``crx_top_step`` with a step placed between the two outputs' locks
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
     - The whole top-level suite rerun on the merge that carries the model
       fix, every word and register read equal to the model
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
     - The pilot unit testbench's singular scenario with the reset values
       of CMA_WORDS, SYNC_TIMEOUT and ACQ_TIMEOUT, and the initial taps
       giving the singular outputs again after a full re-initialization:
       singularity at the release of word 8,507, acquisition timeout at
       16,383, a second singularity at 24,891, no lock in 26,000 words, and
       the testbench's own reading of the acquisition rules equal to the
       RTL at every release. A
       top-level acquisition at a polarization state that makes CMA
       singular is also needed, since no top-level test reaches a
       singularity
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
     - ``crx_top_los_return`` seed 1: first locked output word 24,892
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
     - presetn resets the pending copy and leaves the committed copy to take
       it at the next commit edge, so every unit changes settings at one
       word, and the word-level model holds through a register reset.
     - ``crx_top_resets`` with presetn between the adaptation's copy and the
       load word of a committed tap load, and a twin run with gaps, both
       equal to the model
   * - RX14
     - The locked frequency loop has a loop gain of K = 2.62 / 2^SLOPE_GAIN
       and applies the update of interval k from interval k+2, so the
       residual obeys x(k+2) = x(k+1) - K x(k), which is stable only for
       K < 1. SLOPE_GAIN 0 and 1 (K 2.62 and 1.31) are accepted by the
       register but make the residual grow by a factor of about 1.6 and 1.14
       per interval until the phase search slips and lock is lost.
     - Low
     - A SLOPE_GAIN written below 2 is stored as 2, and the registers
       chapter gives the stable range, as it does for SLIP_CONFIRM.
     - ``crx_top_freq`` seed 1 with FREQ_LOOP 0x00400013: lock at word
       8,544, lost at 9,470, the model in agreement. With 0x00400003 lock is
       lost at 8,864. With 0x00400023 and the reset value 0x00400043 lock
       holds to the end of the run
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
     - The interface gives the rule as the registers chapter does: a write
       in access cycle c commits at word 64m when word 64m-1 was accepted at
       the port in cycle c-2 or later, and at word 0 when word 0 was accepted
       in cycle c-1 or later.
     - A top-level directed case with writes in cycles a-1 to a+3 around
       word 63 and around word 0, the model's commit words taken from the
       interface text
   * - RX16
     - The interface and registers chapters give ``irq`` as the OR of
       IRQ_STATUS and IRQ_MASK. Read literally, IRQ_MASK 0x01 with no event
       raises ``irq``. The RTL raises it only for a status bit whose mask
       bit is set, which is what the rest of the registers chapter assumes.
     - Low
     - Both chapters give ``irq`` as the OR over the bits of IRQ_STATUS
       and IRQ_MASK combined bit by bit with AND.
     - A top-level directed case with IRQ_MASK set and no event, expecting
       ``irq`` low
