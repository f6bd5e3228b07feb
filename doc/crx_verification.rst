Receiver verification plan
==========================

The receiver is verified at its ports against two independent references.
The word-level reference model (package ``imt_crx_model_pkg``, written from
the receiver chapters) predicts every output word, ``crx_lock`` at quiet
points, every ``pslverr`` and every register read. The channel generator's
own record of the transmitted symbols checks what no model can vouch for:
that an unerased data symbol never leaves with a wrong quadrant, that the
two output polarizations carry the right, aligned data, and the pre-FEC bit
error rate after lock. Expected values come from the model or from the
transmitted symbols, never from the design.

Channel generator
-----------------

The generator (class ``imt_crx_channel`` with its settings in
``imt_crx_channel_cfg``) produces the sample words of one subcarrier on
demand, one 42-sample word per polarization at a time. Settings and events
are drawn once per run or per event. Per sample only arithmetic and the
Gaussian draws of the noise and the phase noise are done, and every filter
tap is computed when the run is configured.

.. list-table::
   :header-rows: 1

   * - Stage
     - Model
   * - Transmitter
     - Gray DP-16QAM from a uniform bit source. Symbol n is a pilot when n
       mod 21 equals the pilot lane (0..20, drawn per run), in both
       polarizations. Pilots take two bits per polarization from
       ``imt_crx_prbs`` of the model package (x^7 + x^6 + 1 on X, x^7 + x^3 +
       1 on Y) with random nonzero seeds, and the mapping is the package's
       ``crx_map_16qam``
   * - Pulse
     - Raised cosine with roll-off 0.2, truncated to 14 symbol periods
       (6 on each side of the fractional sample point), at two samples per
       symbol. The pulse is one at its center, so an on-time sample carries
       the symbol itself
   * - DGD
     - First-order PMD: the field is projected on two principal states
       (angle drawn per run, 0 for the principal states aligned with X and
       Y), and the two components are sampled DGD/2 early and DGD/2 late
       through their own pulse taps. At 8.4 GBd one symbol is 119 ps
   * - Polarization
     - A launch unitary (identity, swap, the state whose fourth powers
       cancel with kappa 45 degrees and eta = zeta = 22.5 degrees, or random)
       followed by a rotation about a random Stokes axis at a set speed in
       rad/s, updated once per word
   * - Carrier
     - Frequency offset, a Wiener phase whose step variance per sample is
       2 pi times the combined linewidth times T/2, a random start phase and
       phase jumps
   * - Noise
     - White complex Gaussian noise through a root-raised-cosine filter of
       the same roll-off (8 symbol periods, unit power gain), the receiver
       front end's matched filter. The complex noise variance of a sample is
       10 / (Es/N0) in units of the 16QAM level, so an on-time sample has
       exactly the Es/N0 of a data symbol per polarization. Pilots are left
       out of Es
   * - Converter
     - 16 codes per level (16 and 48 before noise), rounded half up, and
       saturated at -128 and 127. The receiver clips -128 itself
   * - Sampling
     - Sample 2j of symbol lane j is taken at symbol time j plus the
       sampling phase (0 to 0.999 symbol, drawn per run)

Events are placed at a sample of an output word. The last two draw no
random numbers, so a run that does not use them draws the same channel as
before they existed.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - Phase jump
     - The carrier phase steps by the given angle from that sample on. A
       quarter turn at any symbol position tests the region rule; about 50
       degrees at sample 0 of a word makes the phase search slip a quadrant
       (a forced slip made from outside)
   * - Sample drop, sample repeat
     - One converter sample is skipped or presented twice, which moves the
       pilot lane by half a symbol
   * - Loss of signal
     - The signal is removed for a number of words, the noise stays
   * - Saturation
     - The converter input gain is raised (150 to 400%) for a number of
       words
   * - Phase jump of one polarization
     - As a phase jump, but on the channel's output X or Y only. On the
       identity channel this turns one equalizer output alone
   * - Turned pilots
     - The pilots of one polarization in a span of transmit words are sent
       turned by a quarter, which holds back the PRBS lock of that output

Generator self-test
~~~~~~~~~~~~~~~~~~~

``tb_crx_channel`` (test ``crx_channel``) runs the generator into an ideal
receiver (``imt_crx_ideal_rx``) that inverts the known channel without any
adaptation. The ideal receiver takes the recorded carrier phase without the
jumps and adds each jump itself at the converter sample that the event list
names, so the placement of every event is checked rather than replayed. It
then undoes the recorded mixing and the principal-state projection.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - Clean
     - Every data symbol and pilot decided right, levels exactly 16 and 48
       codes, decided pilot bits obey both polynomials, the pilot on time in
       its lane of every word
   * - Mixed
     - Random rotating polarization (100 krad/s), 450 MHz offset, 200 kHz,
       sampling phase 1/2: every symbol recovered, error within the
       converter's rounding
   * - DGD
     - 238 ps (two symbols, so the ideal receiver finds whole samples) on
       random principal states: every symbol recovered
   * - Events
     - Quarter turns at 21 sample positions, a 50 degree jump, two drops and
       a repeat, loss of signal and saturation: every symbol outside the
       loss and saturation words recovered, the pilot lane moved by one
       sample per slip, clipping only inside the burst, zero samples during
       the loss of signal
   * - Noise
     - At 13.9 dB the measured noise power per data symbol is within 3% of
       10 / (Es/N0) and the bit error rate within 8% of the theory of Gray
       16QAM (the tolerance is five standard deviations of the count)

Measured with seeds 1 to 3: noise power 0.4075 to 0.4088 against 0.4074,
BER 0.00993 to 0.01040 against 0.01002.

Model self-test
~~~~~~~~~~~~~~~

``tb_crx_model_selftest`` (tests ``crx_model_selftest``, ``crx_model_step``
and ``crx_model_swap``) runs the model alone on a source of its own and
checks lock, aligned data, the counters and STATUS. Before that it drives
the pilot class alone through quarter-turn steps on X from aligned pilot
400, pilot lane 5, with weak pilots at the inner level (1.0 L) that keep
the signs they are received with. Every event of every LOCKED release and
every erase bit must equal the outcome worked out by hand from the pilot
chapter (section "Tracking" and section "Regions and erasures"), and every
unerased symbol must equal the sent one.

.. list-table::
   :header-rows: 1

   * - SLIP_CONFIRM
     - Weak pilots, turned pilot
     - Slips at
     - Disagreements at
   * - 1, 2, 3
     - none
     - 400
     - none
   * - 2
     - none, 430 turned
     - 400
     - 430
   * - 2
     - 420
     - 400
     - none
   * - 3
     - 402, or 401
     - 400
     - none
   * - 2
     - 401, with or without 430 turned
     - 400
     - 430 if turned
   * - 3
     - 402 and 403, or 402 with 403 turned
     - 404
     - 400 to 403
   * - 2
     - 401, 402 turned
     - 403
     - 400 to 402
   * - 1
     - 401
     - 400
     - none
   * - 1
     - 401 and 402
     - 400
     - 401, 402
   * - 1
     - 400
     - 401
     - 400
   * - 1, 2, 3
     - 399
     - 400
     - 399

The model from before the weak confirming pilot fails this test with the
review's counts, for example one slip and three disagreements at
SLIP_CONFIRM 3 with pilot 402 weak.

``tb_crx_pilot_model`` (test ``crx_pilot_model``) drives the pilot unit
alone with the same step source, one word per cycle, on 14 of these cases,
and steps ``acq_state`` from its own events. Every event, feedback value,
released word and erase bit of the unit must equal the pilot class's, from
the first release to lock and through every step.

Testbench
---------

``tb_crx_top`` instantiates ``imt_crx_top`` and, in the build with
``CRX_TWIN`` defined, a second receiver that gets the same words and the
same APB bus with gaps of its own. The environment (``imt_crx_env``) steps
once per clock: inputs are driven at the falling edge and outputs sampled
through a clocking block. The components are:

.. list-table::
   :header-rows: 1

   * - Class
     - Job
   * - imt_crx_driver
     - Presents channel words with random valid gaps or pauses after given
       words. There is no backpressure. A word presented while the datapath
       is in reset is lost, as it would be upstream
   * - imt_crx_apb_agent
     - APB3 transfers with random bus values outside transfers; a transfer
       in its access phase during a register reset waits for ``pready``
   * - imt_crx_scoreboard
     - Model comparison, latency, the port invariants, the alignment to the
       transmitted data, the region rule and the bit error rate
   * - imt_crx_cov
     - Covergroups and named cover points
   * - imt_crx_scenario, imt_crx_reg_write
     - Constrained-random runs

The model is called in the order of the commit rule of the chapter
"Receiver registers". A
word accepted in cycle t reaches the model in cycle t + 3, when it is on the
input unit's output, and word 0 one cycle earlier, because a write in the
cycle before word 0 reaches that output commits only at word 64. In each
cycle the words due go first, then the write that completed in that cycle,
then the output word of that cycle is compared. A reset reaches the model
when its domain enters reset, two cycles after the pin is sampled low.

Scoreboard checks
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Output words
     - Every output word equals the model's word with the same index since
       the datapath reset: all 160 LLRs, the 8 flags and the index
   * - Latency
     - Output word w leaves exactly CRX_OUT_LAT cycles after input word
       w + 5 was accepted, and that value never changes
   * - Unlocked words
     - A word that leaves while ``crx_lock`` is low is wholly erased (flags
       0xff, every LLR 0)
   * - LLR range
     - No lane holds -16
   * - crx_lock
     - At every quiet point (no input for longer than the latency and every
       released word seen), ``crx_lock`` equals the model's
   * - Registers
     - ``pslverr`` of every write and read as the model expects; at the end
       a snapshot, then all seven counters, STATUS, PILOT_STATUS, FREQ,
       NOISE, IRQ_STATUS and two settings read against the model
   * - Alignment
     - After lock, the data offset of the output is searched over +-45
       symbols on four words with at least 40 unerased symbols. Both
       polarizations must agree on one offset with at least half of their
       symbols decided right. Sixteen locked words without an offset fail
   * - Region rule
     - Below
   * - Steps
     - Below
   * - Gap check
     - The twin receiver's output word o equals the main receiver's word o
   * - State by word
     - In tests that ask for it, STATUS is read back to back. The
       acquisition state of each read equals the model's state after the
       last release that its access cycle can show. The release of word w
       comes 24 cycles after input word w + 5 is accepted and the state
       changes one cycle later, from the chapters' stage latencies

Rotated symbols
~~~~~~~~~~~~~~~

Noise makes single symbols decide in a wrong quadrant, a rotated region
makes nearly all of them wrong. The rule judges groups of symbols, so a
false alarm has a stated probability.

* A region is the 20 data symbols of one polarization between two
  consecutive pilots. For each region of an aligned locked stretch, n is the
  number of its unerased symbols whose two sign LLRs are nonzero and e the
  number of those in a wrong quadrant.
* The region fails when e >= k(n), the smallest k with P(B(n, p) >= k) <
  1e-9, B being binomial. p is the larger of the theoretical quadrant error
  rate of Gray 16QAM 3 dB below the channel's Es/N0 and 0.05. At p = 0.05
  and n = 20, k is 11, while a region rotated by a quarter or half turn has
  about 20 wrong symbols.
* The premise p >= the receiver's real quadrant error rate is checked: over
  4,000 or more judged symbols the measured rate must not exceed 0.05.
* For every quarter-turn channel step the symbols from the one after the
  step up to the next pilot are marked, on the stepped polarization only.
  Their unerased, wrong ones are counted over all steps of a run and judged
  by the same binomial limit, so
  a step near a region's end, which rotates only one or two symbols, is
  still caught when it recurs.
* In the step test, the flags of the output words that hold a step's region
  must total at most 9 (180 lanes).

Bit error rate
~~~~~~~~~~~~~~

Every unerased data bit of an aligned locked word counts, and a zero LLR
counts as half an error. The BER test acquires at 20 dB, drops to 14.5 dB,
waits 300 words and then counts. It fails above the theory at 0.5 dB less
Es/N0 plus four standard deviations of the count.

Bound checker
-------------

``imt_crx_top_checker`` is bound to ``imt_crx_top`` and sees only its ports.
It follows both reset synchronizers itself. Its parameter LATENCY is bound
to CRX_OUT_LAT, the receiver's output latency (31), which the testbench
takes from the same constant.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - a_out_when_released, a_out_only_when_released
     - ``crx_out_valid`` exactly LATENCY cycles after each accepted word from
       the sixth after the datapath reset on, and at no other cycle
   * - a_no_out_in_reset
     - No output word while the datapath is in reset
   * - a_out_known, a_out_data_known
     - Valid, lock and an output word are never unknown
   * - a_unlocked_erased
     - A word that leaves while ``crx_lock`` is low is wholly erased
   * - a_lock_after_word
     - ``crx_lock`` changes only in the cycle after an output word
   * - a_llr_range
     - No lane holds -16
   * - a_no_pready_in_reset, a_pready_in_access, a_pready_only_in_access,
       a_pslverr_with_pready, a_prdata_zero_outside_read
     - APB responses of the register chapter

LATENCY was checked against the design: crx_top_clean fails with LATENCY 32
(a_out_only_when_released). With ``crx_lock`` driven by the acquisition
state itself, seven cycles early, in a copy of the top, crx_top_sample_slip
seed 1 fails a_unlocked_erased three times at its lock loss. The checkers of all ten units are bound
in the same build.

The checkers of the input unit, the acquisition unit, the pilot unit and
the register unit end with a block that states the properties of the
receiver's formal proofs as concurrent assertions, so every test that binds
them checks them too. ``make formal`` proves them on the units alone, as
the document "Formal proofs", section "Receiver", describes.

Constrained-random runs
-----------------------

``imt_crx_scenario`` draws a run. The channel settings carry their own
named constraints, which the scenario narrows to a channel the receiver can
acquire in a short run.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Draws
   * - c_snr
     - Es/N0 12 to 30 dB (15 to 26 dB in c_acquirable)
   * - c_pol, c_rotation
     - Launch state angles, rotation 0 to 100 krad/s (50)
   * - c_dgd
     - 0 to 40 ps (30) and the principal-state angle
   * - c_linewidth, c_freq
     - 0 to 300 kHz (200), -600 to 600 MHz (-300 to 300)
   * - c_sampling, c_frame
     - Sampling phase, pilot lane, PRBS seeds, start phase
   * - c_gaps
     - Gap probability 0, 1 to 10 or 11 to 40%, gaps of 1 to 6 cycles
   * - c_phase_jumps
     - Up to 3 jumps within +-60 degrees and up to 4 quarter or half turns
   * - c_sample_slips, c_los, c_saturation
     - Up to one sample slip, one loss of signal of 1 to 40 words, two
       saturation bursts
   * - c_writes, c_kind, c_setting_values
     - 2 to 12 register writes: settings that keep acquisition possible,
       RESTART, tap staging, TAP_LOAD, FREEZE, interrupt registers,
       read-only and unmapped addresses
   * - c_cross
     - Half of the runs put a setting write, a 50 degree step at sample 0
       and a loss of signal on one commit-boundary word (lag 0 to 2 words)

Coverage
~~~~~~~~

``word_cg`` is sampled per accepted word and crosses the lock state, the
word's event (none, phase jump, forced slip, sample slip, loss of signal,
saturation, lock loss) and the write completed since the previous word
(none, setting, command, tap, refused). ``mode_cg`` is sampled per STATUS
read and crosses the SNR band (below 14, 14 to 18, 18 to 24 dB, above) with
the acquisition state. The same bins are printed as named cover points at
the end of each run, because one simulator reports no covergroup figures.
The checker adds cover properties for locked, unlocked and partly erased
output words. The cover points that ``make coverage`` requires are in the
section "Cover points" below.

Tests
-----

Each test is ``dv/flists/crx_top_<name>.f`` with its ``.top`` and ``.args``
and runs as ``tools/sim.sh crx_top_<name> SEED``. A test passes only on a
``TEST PASSED`` line, which it prints when no check failed and every check
that the test names has run: at least half the words compared with the
model, a quiet-point lock check, the counters, and, where lock is expected,
a first locked word within the acquisition limit, aligned locked words and
judged regions, and on a channel whose events never drop lock, no lock loss
after the first locked word. A test that expects lock runs a set span of
words after its first locked output word, and places its events relative to
it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the common ones
   * - crx_channel
     - Generator self-test
     - See above
   * - crx_top_clean
     - Identity channel sampled on time, 20 dB
     - Common checks
   * - crx_top_static
     - Random static polarization and sampling phase, 20 dB
     - Common checks
   * - crx_top_adapt
     - Rotation 50 krad/s, DGD 30 ps, 100 kHz, 18 dB
     - Common checks over 2,000 locked words
   * - crx_top_freq
     - Offset +-200 MHz, 200 kHz, 18 dB
     - Lock within 20,000 words
   * - crx_top_slip
     - 50 degree step at a word boundary after lock, and 200 words later a
       quarter turn inside a word; the twin pauses 40 cycles right after
       each of these words (design review RX1)
     - Twin words equal, exactly two confirmed slips in the model
   * - crx_top_step
     - Twelve quarter turns at symbol positions across the word, 100 words
       apart (design review RX2)
     - Step symbols, at most 9 flags per step, twelve slips, every step
       judged on aligned words
   * - crx_top_gaps
     - Twin with 25% random gaps, a 50 degree step after lock
     - Every twin word equal to the gap-free word
   * - crx_top_random
     - A drawn scenario
     - Common checks; lock not required
   * - crx_top_cross
     - Three crossings of a setting write, a forced slip and a loss of
       signal on a commit boundary, lags 0, 1, 2
     - Common checks
   * - crx_top_resets
     - presetn alone in mid-traffic with a read waiting in its access phase,
       counters cleared at a quiet point, then crx_rst_n alone in
       mid-traffic
     - The read completes in the first running cycle; a word is accepted in
       the first running cycle after crx_rst_n
   * - crx_top_tap_load
     - TAP_LOAD outside freeze, then FREEZE, 36 staged taps and TAP_LOAD
       (design review RX8)
     - pslverr outside freeze; every applied tap reads back as staged
   * - crx_top_pol_swap, crx_top_pol_cancel
     - Swapped polarizations; the state whose fourth powers cancel
     - Lock within 40,000 words, the acquisition target
   * - crx_top_sample_slip
     - One sample dropped or repeated after lock (design review RX5)
     - Lock lost within 70 words, no rotated region released
   * - crx_top_ber
     - Acquisition at 20 dB, measurement at 14.5 dB
     - BER bound
   * - crx_top_acquire, crx_top_acquire_principal
     - 16 dB, 200 kHz, DGD 30 ps, offset within +-500 MHz, random state or
       the principal states with a random sampling phase, or the one that
       ``+phase_msym=N`` gives in thousandths of a symbol (design review
       RX4)
     - Lock within 40,000 words; long run
   * - crx_top_acquire_plus500, crx_top_acquire_minus500
     - From reset at 16 dB, a random polarization state, DGD 30 ps,
       200 kHz and an offset of exactly +500 or -500 MHz
     - Lock within 40,000 words, held for 2,000 words; state by word
   * - crx_top_singular
     - FREEZE and singular taps (hyx equal to hxx, hyy equal to hxy) loaded
       before word 0 at 20 dB on a random static state, the freeze cleared
       from word 128. Both outputs then stay equal through CMA, lock on one
       polynomial, and the pilot unit finds the singularity (design review
       RX11)
     - Applied taps equal to the staged ones at word 120; exactly one
       singularity in the model; at a quiet point between the update that
       applies the Y-from-X copy and the next one, every tap against the
       model and hyy[k], hyx[k] against conj(hxx[8-k]), -conj(hxy[8-k]);
       lock with PILOT_STATUS showing the two polynomials; state by word
   * - crx_top_cross_writes
     - After lock at 22 dB, LOSS_LIMIT 1 and CMA_WORDS 128, then five
       crossings, each a 50 degree step at sample 0 of word x + 1 with x a
       commit word, so that the slip is confirmed and lock is lost at the
       release of word x. The writes: a setting (LLR_GAIN) committed at x,
       with a counter snapshot, an IRQ_STATUS clear and an IRQ_MASK write
       at a quiet point just before and just after the events of word x;
       FREEZE committed at x; a tap load committed at x of the frozen taps
       read back and changed by one step; HOLD_CMA committed at x; RESTART
       committed at x
     - Slip and lock loss of every crossing on word x in the model; counter
       snapshots, IRQ_STATUS and ``irq`` against the model at each quiet
       point; taps against the model; state by word
   * - crx_top_wait_step, crx_top_wait_step_both
     - Identity channel at 30 dB sampled on time, CMA_WORDS 256. Pilots of
       Y sent turned for 8 words from 16 words after SYNC is entered, and
       once output X has locked alone, a quarter-turn step on X only (design
       review RX9), or on the carrier of both polarizations
     - In the model, X locked and Y not at the release before the step's
       first pilot, and both unlocked after it, still in SYNC; no confirmed
       slip; no unerased locked symbol in a wrong quadrant, which at 30 dB
       noise alone does not cause; state by word
   * - crx_top_los_return
     - 8,000 words of loss of signal, then the signal at -500 MHz (design
       review RX3)
     - Lock within 40,000 words after the signal returns; long run
   * - crx_top_long
     - 50,000 gap-free words after lock on the reference channel
     - Throughput; long run
   * - crx_top_long_s1, crx_top_long_s2
     - The same at other register settings written before word 0
       (``+pilot_reg=4320``: SLIP_CONFIRM 3; ``+adapt_reg=34cd0278``:
       U_LOG2 2), at seeds 2 and 3
     - Throughput at three settings; long run
   * - crx_top_accuracy
     - Acquisition at 20 dB, then the channel at the Es/N0 of
       ``+esn0_cdb`` on AWGN or the reference channel, BER of unerased bits
       over ``+measure_words`` words; run by ``make crx-accuracy-rtl``,
       not by ``make test``
     - Lock held, at least 200,000 bits counted, a parseable result line
   * - crx_system
     - FEC transmit, the channel (coded bits as the data symbols' bits, 20
       dB, DGD 30 ps, 200 kHz), the receiver and FEC receive
     - From the first clean block whose payload matches a sent one, 30
       blocks clean, exact and consecutive
   * - crx_system_long
     - The same on the reference channel (random state, DGD 30 ps, 200 kHz,
       200 MHz) at 15 dB
     - 200 blocks; long run

Counted events
--------------

The testbench samples the reference model after every word it pushes, and
counts an event at each release of the pilot unit. The points therefore name
the rules of the receiver chapters, never signals of the RTL. The APB
responses give the pslverr kinds, and the environment counts the resets and
the per-word bins of ``word_cg`` and ``mode_cg``. Each top-level test prints
every point it hit as ``cover NAME: COUNT`` when it ends.

.. list-table::
   :header-rows: 1

   * - Point
     - Counted when
   * - acq_state.S
     - A word is released in state S (cma, lane, sync, locked)
   * - acq_transition.A_B
     - The state changes from A to B at a release
   * - acq_rule.R
     - The rule R of the chapter "Acquisition control" decides a release:
       restart, acq_timeout, singularity, sync_timeout, lane_fail (a lane
       search without a result), freq_reload
   * - lock_gain, lock_loss.R
     - Lock is gained, or lost by the rule R: restart, hold, los or limit
       (the loss limit), taken in the order of that chapter
   * - slip_confirmed.cN, slip_unconfirmed.cN
     - A release carries a confirmed slip, or an unconfirmed pilot
       disagreement, while SLIP_CONFIRM is N
   * - pol.straight, pol.swapped, pol.singularity
     - A sync without or with the polarization swap, or a release with
       both outputs on one polynomial
   * - pilot_lane.P.delayD, pilot_lane.P.next_word, pilot_lane.same, pilot_lane.differ
     - At a sync, output P (x or y) is delayed by D whole symbols, its
       aligned pilot lies in the next word, and the lanes found for the
       two outputs are equal or differ
   * - los.S
     - A word flagged for loss of signal is released in state S
   * - mode.hold_cma, mode.hold_cma_entered, mode.freeze_locked, mode.freeze_unlocked
     - A release with HOLD_CMA in force in CMA or leaving another state,
       or with FREEZE in force, locked or not
   * - tap_load.applied
     - A TAP_LOAD command commits
   * - pslverr.K
     - An access ends with pslverr: read_unmapped, write_unmapped,
       write_read_only, tap_index_range or tap_load_unfrozen
   * - erase.K
     - A released word is erased: unlocked (whole word while not LOCKED),
       los, saturation, outlier (BPS metric above its limit),
       previous_word (the whole-word erasure of the previous word reaching
       a word through the output delay), region_slip and region_disagree (a
       partly erased word beside a confirmed slip or a disagreement);
       erase.none_locked is a locked word with no erasure
   * - reg_cross.K.E.L
     - A register event K, with E and L seen within 16 words on either
       side of it. K is a setting write at its commit word, a committed
       restart, a change of HOLD_CMA or FREEZE, a committed tap_load, or a
       refused write. E is slip, disagree or quiet, L is loss or held
   * - counter saturation
     - Not printed. The 32-bit counters cannot saturate at the ports in a
       run of any practical length, so the counter test of the
       ``crx_regs`` unit testbench reaches it from a deposited count

Cover points
------------

``make coverage`` runs the receiver's runs named in
``dv/coverage/crx_runs.list``. It fails when no seed of the test that
requires a point below hit it as often as the number in parentheses, or at
all where no number is given. A number is the count that the
run of that list reached in the coverage build, for points that the test
places itself. Points that a drawn scenario or channel reaches by chance
require one hit.

.. list-table::
   :header-rows: 1

   * - Point
     - Required by
   * - acq_state.cma, acq_state.lane, acq_state.sync, acq_state.locked, acq_transition.cma_lane, acq_transition.lane_sync, acq_transition.sync_locked, lock_gain, erase.unlocked, erase.none_locked, pol.straight, pol.swapped, pilot_lane.same, pilot_lane.x.delay0, pilot_lane.y.delay0
     - crx_top_step
   * - slip_confirmed.c1 (12), slip_confirmed.c2 (12), slip_confirmed.c3 (12), erase.region_slip (12)
     - crx_top_step
   * - slip_unconfirmed.c1 (3), slip_unconfirmed.c2 (4), slip_unconfirmed.c3 (4), lock_loss.limit, acq_transition.locked_cma, erase.outlier, erase.region_disagree
     - crx_top_sample_slip
   * - los.cma, los.locked, lock_loss.los, erase.los, reg_cross.setting.disagree.loss
     - crx_top_cross
   * - tap_load.applied, mode.freeze_locked, pslverr.tap_load_unfrozen, reg_cross.tap_load.quiet.held, reg_cross.freeze.quiet.held
     - crx_top_tap_load
   * - reset_presetn_in_traffic, reset_crx_rst_n_in_traffic, access_first_cycle_after_presetn, word_first_cycle_after_crx_rst_n
     - crx_top_resets
   * - pilot_lane.differ, pilot_lane.y.delay1
     - crx_top_acquire_principal
   * - acq_rule.restart, acq_rule.freq_reload, reg_cross.restart.quiet.held, reg_cross.refused.quiet.held, reg_cross.refused.disagree.loss, reg_cross.setting.slip.loss, pslverr.write_unmapped, pslverr.write_read_only, pilot_lane.x.delay1, pilot_lane.y.next_word, erase.previous_word, erase.saturation, lock_loss.restart, acq_rule.lane_fail, los.lane, mode.freeze_unlocked
     - crx_top_random
   * - pol.singularity, acq_rule.singularity, acq_transition.sync_cma
     - crx_top_los_return, crx_top_singular
   * - reg_cross.restart.slip.loss, reg_cross.hold.slip.loss, reg_cross.freeze.slip.loss, reg_cross.tap_load.slip.loss, lock_loss.hold, mode.hold_cma, mode.hold_cma_entered
     - crx_top_cross_writes

The step test makes twelve slips at each SLIP_CONFIRM, and each slip erases
a region. The sample slip runs count their disagreements up to the lock loss
at the loss limit of 4, where confirmed slips count as well. Two random
runs write the PILOT register before word 0: seed 14 sets a lane margin of
255 (``+pilot_reg=42ff``), which the drawn channel never passes, for lane
failures, and seed 12 a margin of 0. The bins of
``word_cg`` and ``mode_cg`` are printed too (``word_*`` and ``band*_mode*``)
and none of them is required.

Points no run reaches yet
~~~~~~~~~~~~~~~~~~~~~~~~~

No run of the list reaches the points below, so they are not required yet.
Each is a known issue of the receiver until the test beside it hits it in
the coverage build.

.. list-table::
   :header-rows: 1

   * - Point
     - Test that is to reach it
   * - acq_rule.acq_timeout, acq_rule.sync_timeout, acq_transition.sync_lane
     - The acquisition tests at +500 and -500 MHz from reset, at a timeout
       shorter than the acquisition. Today only the ``crx_pilot`` unit
       testbench takes these rules
   * - reg_cross.refused.slip.loss
     - The register-event crossing test, with a refused tap load among its
       crossings. ``crx_top_cross_writes`` crosses the other write kinds
       with a confirmed slip and a lock loss
   * - pilot_lane.x.delay2, pilot_lane.y.delay2, pilot_lane.x.next_word
     - ``crx_top_acquire_principal`` at sampling phases (``+phase_msym``)
       that part the outputs by two symbols, and with the pilot near lane 20
   * - los.sync
     - A drawn scenario or a directed case with a loss of signal during
       sync
   * - pslverr.read_unmapped, pslverr.tap_index_range
     - A read of an unmapped address and a TAP_INDEX write above 35 at the
       top level. The ``crx_regs`` unit testbench covers both rules
   * - Counter saturation
     - None at the ports (see above). The ``crx_regs`` run of the list
       reaches it, and its arms count in the line and branch figures

Results
-------

Measured on the integrated receiver at the merge 93dbc53 with the
simulator, seed 1, two runs at a time on a shared two-core machine, with the
``.args`` of each test, so with every register at its reset value. Words are
output words compared with the model. In every run the latency was 31
cycles and every output word and register read equalled the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Words
   * - crx_channel
     - pass
     - 3,370 (generator)
   * - crx_top_clean
     - pass
     - 9,344
   * - crx_top_static
     - pass
     - 9,344
   * - crx_top_adapt
     - pass: no disagreement at 50 krad/s
     - 10,544
   * - crx_top_freq
     - pass
     - 10,044
   * - crx_top_slip
     - pass: two confirmed slips, the twin with its pauses equal word for
       word
     - 9,344
   * - crx_top_step
     - pass at seeds 1 to 3: twelve slips, every step within 9 flags, no
       rotated symbol
     - 10,144
   * - crx_top_gaps
     - pass: every word equal with 3,127 gaps in the twin's input
     - 9,344
   * - crx_top_random
     - pass at seeds 1 to 3 (seeds 1 and 2 lock and then meet their events)
     - 10,100
   * - crx_top_cross
     - pass
     - 9,944
   * - crx_top_resets
     - pass
     - 10,303
   * - crx_top_tap_load
     - pass
     - 9,444
   * - crx_top_pol_swap
     - pass
     - 10,044
   * - crx_top_pol_cancel
     - pass: lock at word 24,929, after repeated restarts in CMA
     - 26,428
   * - crx_top_sample_slip
     - pass: lock lost within the loss window, no rotated region
     - 10,044
   * - crx_top_ber
     - pass: BER 7.93e-3 over 589,920 bits at 14.5 dB on a static channel,
       theory 6.60e-3, bound 9.88e-3
     - 12,544
   * - crx_system
     - pass: 30 blocks clean and exact from the first clean block
     - 12,324 input words
   * - crx_top_long
     - pass: lock at word 8,545, then 50,000 gap-free words, every word
       out once, in order, equal to the model, lock held
     - 58,544
   * - crx_top_long_s1, crx_top_long_s2
     - pass: the same at SLIP_CONFIRM 3 and at U_LOG2 2, lock held, no
       failed region
     - 58,544 each
   * - crx_top_acquire
     - pass: lock at word 8,545 (target 40,000)
     - 10,544
   * - crx_top_acquire_principal
     - pass: lock at word 8,545
     - 10,544
   * - crx_top_los_return
     - pass: relock at word 24,929, 16,929 words after the signal returned
       at -500 MHz
     - 26,928
   * - crx_system_long
     - failed the end-to-end target at that merge (172 of 200 blocks clean,
       198 exact, all from disagreements at weak pilots); passes with the
       weak-pilot rule of the pilot chapter, 200 of 200 blocks clean and
       exact on seeds 1 to 5 (chapter "Receiver accuracy", section "End
       to end through the FEC")
     - 29,732 input words

The BER figure is on a static channel without offset, not the reference
channel of the penalty target, so the target itself is not yet measured.

The receiver with the model runs at 300 to 1,000 words per second in the
simulator, the system test with the FEC at 75 to 200 words per second. A
short test takes 10 to 40 s on one core, the long runs 11 to 68 s, and the
system test about 3 minutes.

Verilator (``--binary --timing --assert``) builds the top-level testbench
with the design, the model and every bound checker in about 5 minutes and
ran crx_top_static at seed 1 in 2 to 6 s (about 1,000 to 2,500 words per
second), passing with every word equal to the model.

The six tests below were added later and measured on the receiver RTL of
commit 36af95e with the simulator, on their seeds in the test list, through
``scripts/run_tests.py`` with two jobs on a shared machine. Every output
word, register read and STATUS read by word equalled the model, and the
latency was 31 cycles. In the same call every other ``crx_top_*`` test,
``crx_channel`` and ``crx_system`` passed (37 runs), and each of those 32
runs printed the same counters, BER and region figures as on 36af95e itself,
so the testbench changes left the channel's draws as they were. On the RTL
of a3a55e8, which changed the register reset rule, all 38 runs passed again
with the same figures for the six, each in 7 to 11 s on a less loaded
machine. Verilator
(``--binary --timing --assert``) ran all six at seed 1 and passed each in 1
to 16 s.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - Result
     - Words
     - Time
   * - crx_top_acquire_plus500 (1)
     - pass: first locked output word at input word 8,545, held for 2,000
       words, NCO at 500.0 MHz
     - 10,544
     - 26 s
   * - crx_top_acquire_minus500 (2)
     - pass: lock at input word 8,545, held, NCO at -500.2 MHz
     - 10,544
     - 21 s
   * - crx_top_singular (1)
     - pass: staged taps read back at word 120, singularity at the release
       of word 8,507, the Y-from-X taps applied from word 8,560 and equal to
       the chapter's copy of the X taps, lock at input word 17,053 with X on
       the Y polynomial and Y on the X polynomial (swap set)
     - 17,852
     - 27 s
   * - crx_top_cross_writes (1)
     - pass: all five crossings with the slip and the lock loss on the
       commit word (8,704, 9,344, 10,112, 10,752, 11,456), snapshots and
       IRQ_STATUS before and after the events of word 8,704 as the model
       gives, relock after each crossing
     - 12,069
     - 29 s
   * - crx_top_wait_step (1)
     - pass: SYNC from the release of word 551, X locked alone at 571, a
       quarter turn on X from word 585 unlocked it at the release of word
       584, lock at input word 641, no unerased symbol in a wrong quadrant
     - 1,240
     - 26 s
   * - crx_top_wait_step_both (1)
     - pass: the same words with the step on both polarizations
     - 1,240
     - 10 s

The state-by-word check was tried against a wrong timing assumption: with
the state taken one cycle early, crx_top_cross_writes had 9 of 6,316 reads
differ, and with it taken two cycles late, crx_top_wait_step had 3 of 626.

These tests cross the register writes with the events at word level, as the
model sees them. A snapshot or IRQ_STATUS clear in the very cycle of the
slip or lock-loss event is checked only by the registers' unit testbench,
which models cycles. crx_top_wait_step was not run against a design without
the fix of RX9, so it is not shown to catch that fault.
