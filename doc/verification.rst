Verification plan
=================

The block is verified against one transaction-level reference model written
as SystemVerilog classes from the chapters "Interface specification" and
"Decoding algorithm". The model predicts, for every framed block, its 90
payload words, its status word and the cycle of word 0. It also predicts the
``rx_lock`` pin, the coded transmit stream, every register read and the
counter snapshots. Expected values always come from the model, never from
the design.

Reference model
---------------

The model lives in ``dv/model`` and is compiled as two packages. The lane,
code tables, conditioning and whole-block decoding are in
``imt_model_pkg``. The block-level classes are in ``imt_top_model_pkg``.

.. list-table::
   :header-rows: 1

   * - Class
     - Predicts
   * - imt_rx_model
     - Framer states and detection order, the split and overlap rules, the
       rival evaluations and the quality drop, settings sampled at S,
       conditioning, block mean and mean-table entry, decoding with early
       termination, status, payload, release cycle A + L_REL and the
       ``rx_lock`` timeline
   * - imt_tx_model
     - Step keeping, slot numbering, ``tx_in_eob``, underruns and sync
       errors, block assembly with the alignment word, and every coded bit
       of ``tx_out_data``
   * - imt_reg_model
     - Register map, reset values, ``pslverr``, sticky bits, mask,
       ``irq`` and the counters with snapshot and clear

The model is called once per cycle in a fixed order: the register reset,
releases seen by the quality drop, settings sampled at S, the transmit
port, the APB write of the cycle, then the framer on the accepted word.
This order gives the rules of the specification on writes that meet a
sample point.

Long runs turn decoding off in the model. The model then takes the input
hard decisions as the decisions of the block. This is exact only on an
error-free channel, where every pass decides the input codeword, so early
termination stops after pass 3 and no bit is corrected. The comparison of
each payload with the transmitted block guards that assumption.

Counter and interrupt events are logged with the window of cycles in which
the specification lets them land. A snapshot must lie between the events
that certainly landed and those that possibly did, so a check never depends
on a pipeline delay the specification does not fix.

Testbench
---------

``tb_top`` instantiates ``imt_top`` and nothing else. The checkers are added
by their file list. One environment object steps the model and compares the
ports every cycle. Inputs are driven at the falling edge and outputs are
sampled through a clocking block at the rising edge.

The environment notes, for each reset pin, the cycle j whose closing edge
first samples it high after a pulse, and treats the domain as running from
cycle j + 2. Port checks start in cycle 3, because the state is unknown
until the reset pins, low from time 0, have passed the synchronizers.

.. list-table::
   :header-rows: 1

   * - Component
     - Function
   * - APB agent
     - Zero-wait APB3 accesses, blocking or timed to complete in a given
       cycle
   * - Receive driver
     - Direct mode plays a stream built with the model's encoder. Loopback
       mode carries the observed ``tx_out`` words with noise and valid gaps.
   * - Stream builder
     - Coded blocks, noise prefixes, erasure bursts, marker corruption,
       false alignment words in the payload, constructed LLR patterns,
       slips and valid gaps
   * - Transmit source
     - 90-word blocks with ``tx_in_sob``, late start, gaps where the
       transmitter is not ready, and forced underruns
   * - Scoreboard
     - ``rx_out`` against the model cycle by cycle, ``rx_lock``, ``irq``,
       register reads, the coded stream, and a clean block's payload against
       the payloads that were sent. In long runs every block's payload is
       also compared with the transmitted block under it, which must be the
       one after the previous block's.

The channel is BPSK over AWGN. A bit is sent as +1 for 0 and -1 for 1, noise
of deviation sigma is added for the requested Eb/N0 at the code rate
14,400/16,384, and the input code is round(4y), saturated to -16..15. A clean
channel sends +4 and -4.

An erasure burst of L bits sets the erase flag of every 20-lane group that
holds at least one of its bits, so up to L + 38 positions are erased. The
LLRs under the burst are random codes, as a real erasure carries no
information.

Constrained-random stimulus
---------------------------

``top_random`` and ``top_random_long`` draw every block and every event
from transaction classes with ``rand`` fields and named constraint blocks
(``dv/tb/imt_txn.sv``). The stream builder, the receive driver, the APB agent
and the scoreboard are those of the directed tests, so the model predicts
every output. An object is randomized once per block or per event, never per
LLR, and the payload is filled in ``post_randomize``. Verilator solves about
ten ``randomize()`` calls a second on a loaded machine and mishandles array
size constraints, so no class constrains the size of an array. A ``dist`` and
an equality never apply to one field at once, because Verilator then
reports the constraints as unsatisfiable.

.. list-table::
   :header-rows: 1

   * - Class
     - Constraint block
     - Draws
   * - imt_stream_txn
     - noise_c, underrun_c
     - 0 to 400 noise lanes before the first block, and transmit underruns
       at 0 to 2 per 1,000 cycles
   * - imt_block_txn
     - snr_weight_c, snr_c
     - Band clean (weight 5), high (6.0 to 7.0 dB, 2), mid (5.0 to 5.75 dB,
       2) or low (4.25 to 4.75 dB, 1), Eb/N0 in steps of 0.25 dB
   * -
     - burst_count_c, burst_c
     - 0 to 3 erasure bursts (weights 6, 4, 1, 1), each 1 to 384 bits long
       and inside the block
   * -
     - gap_count_c, gap_c
     - 0 to 3 valid gaps of 1 to 8 cycles at offsets inside the block
   * -
     - false_marker_weight_c, false_marker_c
     - A copy of the alignment word in the payload (weight 1 in 10), at row
       1 to 119 and column 0 to 56
   * -
     - marker_weight_c, marker_c
     - Marker intact (weight 16), damaged (3, 1 to 5 sign flips, still a
       match) or broken (1, 12 to 30 flips, a miss at any THRESHOLD the test
       writes)
   * -
     - slip_weight_c, slip_c
     - A slip of 1 to 200 lanes, dropped or inserted 8,000 lanes into the
       block (weight 1 in 40)
   * -
     - cross_weight_c, crossed_c, cross_group_c, cross_marker_c
     - The crossed mode, below
   * -
     - hunt_cross_weight_c, hunt_marker_weight_c, hunt_c
     - While the framer is expected to hunt, no broken marker, no slip, and
       no crossing other than match (weight 1 in 4)
   * - imt_reg_txn
     - group_c, index_c
     - A table write (MEAN, ALPHA, BETA) or a setting write (CTRL, COND,
       FRAMER, ALIGN_LO or ALIGN_HI) and its entry
   * -
     - table_c, cond_c, early_c, framer_c
     - Clip bound 4 to 31, beta scale 8 to 24, alpha 4 to 16, beta 4 to 24,
       GAIN 5 to 14, FLOOR 0 to 2, ERASE_LIMIT from half its reset value to
       its reset value, early termination on (weight 7 in 8), THRESHOLD 6 to
       10, LOCK_COUNT 1 to 4, UNLOCK_COUNT 1 to 6, FAIL_LIMIT 0 to 5 and
       FAIL_DIST at its reset value
   * - imt_event_txn
     - kind_weight_c, delay_c, reset_c
     - After 20 to 400 cycles, a table write (weight 5), a setting write
       (3), a reset (1) or nothing (1). A reset pulls presetn, rx_rst_n or
       tx_rst_n (weights 2, 1, 2) low for 1 to 5 cycles.

The test follows the framer at its reset settings while it builds the
stream, from the markers and slips it has drawn, and ignores resets and
writes. Before each block it switches on either the locked weights or the
hunting ones with ``constraint_mode``. A stream that breaks markers at the
locked rate while the framer verifies rarely reaches lock again, so the
hunting weights keep markers whole.

ALIGN_LO and ALIGN_HI are written with their current value, because another
word would stop every lock for the rest of the stream. The write still clears
a candidate while the framer hunts. ERASE_LIMIT is never written above its
reset value, because above it an erasure burst in noise can hide a wrong
codeword (interface specification, section "Low confidence").

The crossed mode is a weighted field of the block transaction
(``cross_mode``: none 8, miss 3, slip 1 and match 2 while the framer is
expected to be locked). In the modes other than none, ``crossed_c`` picks
one marker check and the test places three events
on the cycle that accepts the word holding that marker's last bit: erase
flags (``cross_erase``, never zero) on the word, and a table or setting write
(``cross_group``, weights 2 and 1) timed to complete in that cycle. The erase
flags leave the LLRs in place, so they do not change the marker. When no
block up to the middle of the stream has drawn a miss crossing with a table
write, the next block expected to be locked is randomized with that mode and
group forced, so every seed and every simulator's random stream holds one.

.. list-table::
   :header-rows: 1

   * - Mode
     - Marker check that takes the crossing
   * - miss
     - The block's own marker, broken, so a locked framer misses it
   * - slip
     - The 1st to 5th marker position of the old grid after a slip in the
       block (weights 3, 1, 1, 1, 3), so the 5th is the loss of lock at the
       default UNLOCK_COUNT
   * - match
     - The block's own marker, intact, so the framer matches, verifies or
       acquires lock

A crossing closer than 12 words to the previous one is dropped, and
background writes and resets keep 60 cycles clear of the next crossing, so
that every timed write completes in its cycle. The test prints each crossing
and fails when none completed in its cycle. Whether the framer is locked at
a crossing depends on the stream before it, so the lock event is measured by
the covergroup below rather than assumed.

Covergroups
-----------

The random tests sample four covergroups (``dv/tb/imt_cov.sv``). Crosses are
plain crosses of whole coverpoints, because Verilator ignores ``binsof``.
Verilator also returns 0 from ``get_coverage()``, so the tests count every
bin themselves and print it as ``cover POINT.BIN: COUNT`` or ``cover
CROSS.A.B.C: COUNT``, bins never hit included. A cross bin is named after
the three bins it combines. The percentages that the simulator reports are printed on
one ``covergroup`` line.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled
     - Coverpoint: bins
   * - block_cg
     - Once per block transaction
     - snr_band: clean, high, mid, low. burst (longest burst): none,
       short_burst (up to 64), up_to_256, past_256. marker: intact,
       damaged, broken. slip: none, dropped, inserted. false_marker: none,
       copy. gaps: 0, 1, 2, 3. cross_mode: none, miss, slip, match.
   * - event_cg
     - Once per event transaction
     - event: table_write, setting_write, reset, idle. write_target: mean,
       alpha, beta, ctrl, cond, framer, align (the printed counts include
       the crossed writes).
       reset_domain: presetn, rx_rst_n, tx_rst_n.
   * - cycle_cg
     - Every cycle, after the model has stepped
     - erase (an accepted word with erase flags): none, flagged. lock (the
       model's framer event, the most severe first): loss, acquire, miss,
       verify_miss, match, none. write (an APB write completing without
       ``pslverr``): table_write, setting, other, none.
   * - release_cg
     - Every block on ``rx_out``, from the status seen on the port
     - snr_band of the block transaction that the block was framed on.
       passes: p3, p4, p5, p6. clean: clean, flagged.

The crosses are ``erase_lock_write`` (erase x lock x write, 48 bins) of
``cycle_cg`` and ``band_passes_clean`` (snr_band x passes x clean, 32 bins)
of ``release_cg``. A released block is traced to its transaction through the
word that held its first bit. A block framed at no transaction's start, such
as one on the old grid after a slip, is counted as
``random_block_off_grid`` and not sampled.

The runs below were made with ``tools/sim.sh TEST SEED`` on the seeds of
``dv/tests.list``, top_random from a random start state of ``imt_top`` and
top_random_long from the four-state start.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Blocks built
     - Blocks out
     - Crossings in their cycle
     - Cycles
     - Result
   * - top_random
     - 1
     - 40
     - 30
     - 15
     - 4,948
     - Pass
   * - top_random
     - 2
     - 40
     - 27
     - 13
     - 4,967
     - Pass
   * - top_random
     - 3
     - 40
     - 16
     - 15
     - 4,734
     - Pass
   * - top_random_long
     - 1
     - 300
     - 261
     - 108
     - 32,329
     - Pass

top_random also builds and runs in Verilator with the options of the
coverage script plus ``--coverage-user``, which the covergroups need::

    verilator --binary --timing --assert --coverage-line --coverage-user \
      -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
      --top-module tb_top -f dv/flists/top_random.f -Mdir BUILD/obj -o tb_top -j 2 \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
    BUILD/obj/tb_top +verilator+seed+1 +seed=1 +test=top_random \
      +verilator+error+limit+100 +verilator+coverage+file+BUILD/coverage.dat

The lower optimization levels keep the build to a few minutes (chapter
Coverage, section Build time). Seed 1 passed in Verilator with 23 blocks out, 15 crossings
in their cycle and 4,952 cycles in 19 s of wall time. Its stimulus differs
from the same seed in the simulator, because the two solvers draw
differently. The covergroup bins also appear in the coverage data file, and
``get_inst_coverage()`` returned nonzero figures in that run.

top_random_long hit every bin it requires. Before the lane rule for
positions with no competitor and reliability 0 (chapter "Decoding
algorithm", section "SISO lane"), two blocks of the clean band were reported
clean with payloads 20 and 16 bits away from the transmitted ones, under pass
tables far above their reset values. With that rule and the column rule of
the low-confidence flag in the design and the model, it passes. The run took 2
to 7 minutes of wall time on the shared machine, depending on its load.

The transmit underruns that top_random seed 2 draws changed with these
rules, and its run now holds a word 0 29 cycles before a transmit reset. The
model takes the count of a block that such a reset cuts as uncertain, and
the seed passes.

Tests
-----

Every test is ``tb_top`` with ``+test=NAME``, runs under a cycle watchdog,
prints its progress, a summary line and ends with ``TEST PASSED`` or
``TEST FAILED``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - top_smoke
     - Clean blocks through the transmitter and back, payload in equal to
       payload out, clean status, latency exactly L_REL
   * - top_noisy
     - 36 blocks at 5.5 dB Eb/N0 (every block needs correction), each bit
       exact against the model in payload, status and cycle
   * - top_random
     - 40 blocks and their events drawn from the transaction classes below,
       with crossed writes, each bit exact against the model in payload,
       status and cycle
   * - top_random_long
     - The same with 300 blocks, so that rarer crossings and every reset
       domain occur
   * - top_corners
     - A copy of the alignment word during acquisition, lock lost mid-block
       and regained at a new offset, tied reliabilities, the code -16, and a
       table write in the cycle of an erasure and the fifth marker miss
   * - top_review
     - DR2, DR3, DR4, DR5 and DR6 of the design review
   * - top_review2
     - An alignment word written during the hunt, a transmit underrun and a
       late source
   * - top_zero_rows0 to top_zero_rows7
     - All-zero payload at input magnitude 15 from every start row, 16 rows
       per test (rows 0 to 15 in top_zero_rows0, 16 to 31 in top_zero_rows1
       and so on) so that the shares run in parallel. Each start runs until
       two clean zero-payload blocks arrive on the true phase, with at most
       three quality drops and three falls of rx_lock, and must end with the
       framer locked on the true phase.
   * - top_zero_mag4
     - The same from every ninth start row at the testbench's clean input
       magnitude of 4, where the decoded field of a wrong phase is only 6
       bits off
   * - top_zero_vary0 to top_zero_vary7
     - The same from every start row, 16 rows per test, with every sign right
       and each input magnitude drawn from 1 to 15 on its own. A wrong phase
       then decodes uncorrectable with its field 0 to 8 bits off, so the drop
       rests on the rival and the uncorrectable block.
   * - top_copy_acquire
     - Ten cases at the reset settings, each from a receive reset. Every
       block carries a random payload with a copy of the alignment word at
       block bit 128r + c (row r from 1 to 119, column c from 0 to 56, drawn
       once per case), magnitudes are drawn from 4 to 15 per position, and
       the stream starts inside a block before the copy, so the framer locks
       on the copies first. Each case must frame some blocks on the copies'
       phase, drop exactly once (one fall of rx_lock) and then stay on the
       true phase, where every later block must be clean and carry its sent
       payload (at least 5 of them). The model must end locked on the true
       phase and rx_lock high.
   * - top_copy_relock
     - Six cases of the same blocks, locked first on the true phase. Five
       consecutive markers then carry 20 sign errors each, so the lock is
       lost, and the hunt meets the copy in the lock-lost block first. Every
       block before the spoiled markers must be clean with its sent payload,
       the lock must be lost by misses exactly once, and the case must then
       pass the checks of top_copy_acquire, with two falls of rx_lock.
   * - top_noisy_hold
     - Three clean blocks, then 20 blocks of a random payload at 3.5 dB at
       the reset settings. Every framed block must come out in order, a run
       of at least 8 uncorrectable blocks must occur, and the lock must hold
       (one rise of rx_lock and no fall, no lock-lost block, LOCK_LOSS and
       the lock-lost interrupt bit 0), because no block has a rival.
   * - top_fail_dist
     - Noisy blocks at 3.75 dB with FAIL_DIST 0 and FAIL_LIMIT 1, then at
       3.5 dB with FAIL_DIST 2 and FAIL_LIMIT 2. The model predicts the drops
       and the hunts that follow. Then clean blocks at FAIL_DIST 2 whose
       alignment fields are sent 1 or 2 bits off the word, which must cause
       no drop and must hit the within-FAIL_DIST point whatever the noise
       draw of the simulator, and clean blocks whose fields are sent 3 bits
       off, which must cause a drop. Every block of these streams carries a
       copy of the alignment word at one place, so that every block has a
       rival.
   * - top_fail_off
     - FAIL_LIMIT 0 with FAIL_DIST 0 on noisy blocks at 3.5 dB that carry a
       copy of the alignment word, and
       FAIL_LIMIT 0 on an all-zero payload locked at a wrong phase. rx_lock
       rises once and never falls, no block is flagged lock-lost, and
       LOCK_LOSS and the lock-lost interrupt bit stay 0.
   * - top_relock
     - LOCK_COUNT 1 and FAIL_LIMIT 1 on an all-zero payload locked at its
       row 127 copy, 23 cases. The block framed at the lock has no rival, so
       the second block is the first one counted. The input is held so that
       the drop falls in the words around the end of wrong-phase block 4 or
       the start of block 5 at 13 lane positions, with and without idle
       cycles at the drop. The
       model decides what is framed and flagged, and it must frame the block
       at the next marker one block on.
   * - top_resets
     - Each reset alone in traffic, with an access in cycle j + 2 after the
       pin is sampled high in cycle j. After presetn a register read must
       complete in that cycle. After rx_rst_n the words of cycles j + 1 and
       j + 2 carry 3 and 5 erase flags, and ERASE_FLAGS must rise by exactly
       5. After tx_rst_n, tx_in_ready must be low in cycle j + 1 and high in
       cycle j + 2, where word 0 with ``tx_in_sob`` is taken and must open
       block 0 on the coded stream. A second transmit reset presents a word
       without ``tx_in_sob`` in its first cycle, which must be taken and
       dropped, and leaves the next word 0 held while ALIGN is written.
   * - top_regs
     - Reset values, read-back, ``pslverr``, W1C, mask and ``irq``,
       snapshots and clear against the model. In traffic, two consecutive
       input words carry 3 and 5 erase flags, and a snapshot whose access
       phase is two cycles after the first word must hold its 3 flags and not
       the 5 of the second (chapter "Interface specification", section
       "Counters"). A later snapshot must hold all 8.
   * - top_long
     - 2,000 back-to-back blocks in loopback (DR7). Every framed block comes
       out once, in order, at latency L_REL, with the status of an
       error-free block and the payload of the next transmitted block. The
       variants below change the settings.
   * - top_erasure
     - Three clean blocks to lock, then 24 clean blocks with one erasure burst
       each, at the reset ERASE_LIMIT of 99. The burst lengths are drawn in
       turn from 1 to 61 bits, whose groups never cover more than 99
       positions, from 100 to 256 bits and from 1 to 256 bits, so that both
       classes below occur, and the 20-lane groups of each burst stay inside
       its block. Every block must come out with the payload that was sent. A
       block whose erase flags cover at most 99 positions and leave at most 3
       columns with 2 erased positions must be clean, and any other must be
       low-confidence and not clean (chapter "Interface specification",
       section "Low confidence"). The test prints the size of each class.
   * - top_erase_cols
     - 32 blocks on a clean channel with erasures of the kinds below, in four
       streams of 8 blocks, each from a receive reset. The streams start from
       four classes of lanes modulo 32, so that the blocks start at 20
       distinct lanes. The low_confidence bit of every block must follow from
       its packed input by the rules of the chapter "Decoding algorithm",
       section "Conditioning", and a block reported clean must carry the sent
       payload. ERASE_LIMIT is written above the erased count of every block
       (table of stream starts below), so that the column rule alone flags
       them.
   * - top_two_rows
     - A recorded block (``dv/tests/cases/two_rows_block.txt``) of noise at
       5.25 dB with 280 erased positions, 260 of them in one run over two
       rows, which once decoded to a weight-16 neighbour of the sent block and
       was reported clean. It is framed after four clean blocks at a lane
       where its erase flags fall on whole 20-lane groups, and three clean
       blocks follow. The test checks that the recorded sent bits are a
       codeword carrying the alignment word, expects the recorded block to be
       low-confidence and not clean by its own count of erasure-full columns,
       and prints how far its payload is from the sent one. Every other block
       must be clean.
   * - top_tables
     - 30 blocks on a clean channel at input magnitude 4 with one erasure
       burst of 100 to 256 bits each, every third in the parity rows, under
       five sets of ALPHA and BETA far above their reset values: flat alpha
       16 and beta 24, flat 16 and 16, flat 12 and 20, flat 24 and 31, and
       random alpha 12 to 24 and beta 16 to 31 per pass, with ERASE_LIMIT
       written to 280. Every block must come out with the sent payload, and
       its low_confidence bit must follow the column rule.
   * - top_latency
     - Latency from the last bit (exactly L_REL) and from the first bit (at
       most 480) on every block of gap-free streams at three phases
   * - top_ber
     - One point of the accuracy curve: 200 blocks at ``+ebn0_mdb`` through
       the float model's channel convention at the default registers,
       payload errors counted against the transmitted blocks. The test fails
       when the true phase is left: every framed block must come out once
       and in order as the transmitted block after the previous one, rx_lock
       must rise once and never fall, and LOCK_LOSS and the lock-lost
       interrupt bit must stay 0. Run by ``make accuracy-rtl``, outside CI.

The blocks of ``top_erase_cols`` are of the kinds below. The exact_four and
three_cols kinds hold the column rule's limit of 4 columns with 2 erased
positions from both sides, and the edge_run_131 and edge_run_132 kinds its
limit of a run of 131 positions. Every burst is widened to the 20-lane groups
of its erase flags before the test counts the erased positions of a column,
and the test keeps its own copy of the rule's depth of 2 and count of 4. The
kinds that use a weight-16 word draw two weight-4 codewords of the component
code, one for the rows and one for the columns, from the syndrome columns
that the test computes from g(x) itself. At every erased position of those
rows and columns the input sign is the sent bit XOR the product of the two
words, so a four_rows block holds a codeword of the product code at its
erased positions.

.. list-table::
   :header-rows: 1

   * - Kind
     - Erasures
     - Expected
   * - four_rows
     - One burst per row over the 4 columns of the weight-16 word in each of
       its 4 rows, the columns within 17 neighbouring ones, plus one or two
       bursts of up to 40 bits, at most 280 erased positions in all
     - Low-confidence by the column rule, never clean
   * - three_rows
     - The same as four_rows in 3 of the 4 rows
     - Low-confidence by the column rule, never clean
   * - exact_four
     - A 1-bit burst in each of two rows whose 20-lane groups share exactly 4
       columns, plus at most one burst of up to 40 bits, so that exactly 4
       columns hold 2 erased positions
     - Low-confidence by the column rule, never clean
   * - three_cols
     - The last group of row 127 and of one other row of a weight-4 row word
       through row 127, plus at most one burst of up to 40 bits, so that
       exactly 3 columns (125 to 127) hold 2 erased positions. The columns of
       the weight-16 word are 125 to 127 and the one that completes them.
     - Not set by the column rule
   * - edge_run_131
     - One burst over the last 131 positions of the block, with random input
       under it
     - Not set by the column rule, sent payload
   * - edge_run_132
     - The same over the last 132 positions
     - Low-confidence by the column rule, never clean, sent payload
   * - random
     - Two to four bursts of up to 120 bits with random input under them
     - By the rules
   * - long_run
     - One run of 140 to 380 consecutive erased positions (380 in the first
       of its stream) with random input under it, ERASE_LIMIT 400
     - Low-confidence by the column rule alone, never clean

Two 20-lane groups in different rows share a multiple of 4 columns, because
each row moves the groups on by 8 lanes. Only groups that both end at column
127 can share another number, and row 127 is the only row whose group ends
there without running on into the next row. So a three_cols block needs row
127 and a block start of 3 modulo 4, where the later group can start at
column 125. Inside a block a run is a whole number of groups, so the runs of
131 and 132 positions end at the block end and need block starts of 7 and 8
modulo 20. The test places the edge runs on the blocks that start there and
shuffles the other kinds around them. A three_cols or edge run block spills
its last group into the next block, so no such block follows another, and
the random start lanes are drawn among those where such an order exists.

.. list-table::
   :header-rows: 1

   * - Stream start
     - ERASE_LIMIT
     - Kinds
   * - Lane 0
     - 280
     - edge_run_132 (2), four_rows (3), three_rows, exact_four, random
   * - Lane 159
     - 280
     - edge_run_131 (2), three_cols (2), four_rows (2), three_rows,
       exact_four
   * - A random lane of 3, 7, 11 or 15 modulo 32
     - 280
     - edge_run_131 (2), three_cols (2), four_rows (2), exact_four, random
   * - A random lane of 20 or 24 modulo 32
     - 400
     - edge_run_132 (2), long_run (6)

The long run takes its settings from ``+settings``, and each variant is a
test of its own so that they run in parallel. ``make test`` runs top_long
for the whole 2,000 blocks and the four variants for 400 blocks each
(``+blocks=400`` in ``dv/tests.list``), which keeps CI within its time. You
run all five for 2,000 blocks with ``make long``, from
``dv/tests_long.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - +settings
     - Settings written before traffic
   * - top_long
     - 0
     - Reset values
   * - top_long_s1
     - 1
     - Random mean, alpha and beta table entries, GAIN 12
   * - top_long_s2
     - 2
     - Early termination off
   * - top_long_s3
     - 3
     - LOCK_COUNT 1, UNLOCK_COUNT 1, FAIL_LIMIT 0
   * - top_long_s4
     - 4
     - THRESHOLD 4, LOCK_COUNT 15, UNLOCK_COUNT 15, FAIL_LIMIT 15

Cover points
------------

The model and the environment count the events below and print them. A test
fails when a point it requires was hit fewer times than the number in
parentheses, or not at all where no number is given.

.. list-table::
   :header-rows: 1

   * - Point
     - Required by
   * - clean
     - top_smoke
   * - lock, lock_lost_by_misses, verify_miss
     - top_corners
   * - lock_inside_previous_block
     - top_review, top_relock
   * - quality_drop
     - top_zero_rows0 to top_zero_rows7, top_zero_mag4, top_fail_dist
   * - quality_drop (10)
     - top_copy_acquire
   * - quality_drop (6), lock_lost_by_misses (6)
     - top_copy_relock
   * - quality_drop, quality_count_uncorrectable
     - top_zero_vary0 to top_zero_vary7
   * - quality_rival (40), quality_count_uncorrectable
     - top_copy_acquire
   * - quality_rival (24), quality_count_uncorrectable
     - top_copy_relock
   * - quality_count
     - top_fail_off
   * - quality_within_dist, quality_count_far
     - top_fail_dist
   * - quality_uncorrectable_no_rival (8)
     - top_noisy_hold
   * - quality_drop_candidate_in_history
     - top_relock
   * - tie_least_reliable, llr_most_negative
     - top_corners
   * - erase_flags
     - top_corners, top_erasure
   * - erasure_short_run_clean (6), erasure_long_run_flagged (6)
     - top_erasure
   * - low_conf_cols (7), low_conf_three_rows (2), low_conf_exact_four (3), not_low_conf_three_cols (4), not_low_conf_run_131 (4), low_conf_run_132 (4), low_conf_long_run (6), long_run_380, erase_cols_start_lanes (20 distinct lanes)
     - top_erase_cols
   * - table_burst_exact (30)
     - top_tables
   * - recorded_block_flagged
     - top_two_rows
   * - low_confidence (3)
     - top_review
   * - corrected
     - top_noisy
   * - reset_apb_in_traffic
     - top_resets, top_review
   * - reset_rx_in_traffic, reset_tx_in_traffic
     - top_resets
   * - align_write_in_hold
     - top_resets
   * - first_access_apb, first_access_rx, first_access_tx, first_access_tx_discard
     - top_resets
   * - counter_checked, erase_flags_snapshot_delay
     - top_regs
   * - erase_lock_write.flagged.miss.table_write, burst.past_256, marker.broken, band_passes_clean.clean.p3.clean
     - top_random, top_random_long
   * - erase_lock_write.flagged.miss.setting, erase_lock_write.flagged.loss.table_write, erase_lock_write.flagged.loss.setting
     - top_random_long
   * - erase_lock_write.flagged.match.table_write, erase_lock_write.flagged.match.setting, erase_lock_write.flagged.acquire.table_write
     - top_random_long
   * - band_passes_clean.high.p3.clean, band_passes_clean.mid.p3.clean, band_passes_clean.mid.p6.flagged, band_passes_clean.low.p6.flagged
     - top_random_long
   * - slip.dropped, slip.inserted, false_marker.copy
     - top_random_long
   * - reset_domain.presetn, reset_domain.rx_rst_n, reset_domain.tx_rst_n
     - top_random_long

The quality points are counted by the model. quality_rival is a framed
block whose rival evaluations matched before its marker check.
quality_count_uncorrectable is a block that the drop counted although its
alignment field was within FAIL_DIST, and quality_count_far one that it
counted although it was correctable. quality_uncorrectable_no_rival is an
uncorrectable block with a matching marker that reset the count because it
had no rival.

The points passes_3 to passes_6, frame_offset classes, clean_payload_sent
and rx_reset_cuts_burst are counted and printed for every run. The random
tests print every other bin of their covergroups and
random_block_off_grid, and require none of them. Most cross bins with a
write or an erase flag and no crossing occur only by chance. A setting write
rarely meets the acquisition, because it has a third of the crossings.
Passes 4 and 5 need a block that is nearly corrected after pass 3, which the
bands reach only now and then. A clean block after six passes at the low
band, or a flagged block after three passes, is rare too.

Running
-------

Run one test with its seed through the simulator script, for example
``tools/sim.sh top_smoke 1``. Tests write nothing into the source tree and
report the simulated cycles, so time the run itself when you need cycles
per second. Add ``+model_only`` to run the model alone against a stream
without checking the design's ports, which is how the model was brought up.

The same testbench builds in Verilator, which measures line and branch
coverage::

    verilator --binary --timing --timescale 1ns/1ps --assert \
      -f dv/flists/top.f --top-module tb_top -j 8 --Mdir BUILD/obj
    BUILD/obj/Vtb_top +test=top_smoke +seed=1 +verilator+seed+1 +verilator+error+limit+100

Verilator stops at the first ``$error`` unless you raise its error limit as
above.

Results
-------

Every test of ``dv/tests.list`` runs in ``make test`` on the seeds, start
states and plusargs that the list gives, and the README gives the result of the release's
regression. Before the lane rule for positions with reliability
0, ``top_random_long`` failed as a known issue: on a clean channel, a block
with one erasure burst and pass tables far above their reset values decoded
to a wrong codeword that was reported clean. With the lane rule and the
column rule of the low-confidence flag it passes in the simulator.

In the Verilator build of ``make coverage``, whose random draw differs,
``top_random_long`` seed 1 once drew a noisy block at 5.25 dB whose erasure
burst wipes two rows. At the earlier column depth of 4 the design and the
model alike decoded it to a weight-16 neighbour of the sent block and reported
it clean (chapter "Design review", finding R4-4).

``top_two_rows`` replays that block. With the column depth of 2, the design
and the model decode it to the same neighbour after 5 passes, 285 corrected
bits and 12 payload bits off the sent block, and flag it low-confidence, so
it is not clean (``tools/sim.sh top_two_rows 1``, and the same in
Verilator). A Verilator build with the flags of ``make coverage`` then ran
``top_random_long`` seed 1 to its end without an error, on the same stream up
to that block.

The quality drop has had two rules before the present one. The first
counted uncorrectable blocks and dropped lock on a noisy true phase. The
second counted only blocks whose decoded alignment field was more than
FAIL_DIST off, and it kept a wrong phase whose field stays close, as with
an all-zero payload at magnitudes drawn per position or a copy of the
alignment word in every block. The rival rule replaced it. The tests below
were run through the simulator script on the seeds of ``dv/tests.list``,
first on the RTL before the framer change and then on the RTL with it. The
wall times include the compile and were taken with two simulations at a
time on a shared machine.

.. list-table::
   :header-rows: 1

   * - Test
     - RTL before the change
     - RTL with the change
     - Wall time
   * - top_zero_vary0 to top_zero_vary7
     - top_zero_vary0 and top_zero_vary7 fail: rx_lock stays high where the
       model drops, on every start row but row 0 (the other six were not run)
     - Pass. Row 0 needs no drop, rows 1 to 120 three, 121 to 124 two and
       125 to 127 one.
     - 146 to 354 s each
   * - top_copy_acquire
     - Fails in all 10 cases, the copies' phase is never left
     - Pass, 9 blocks on the copies' phase, one drop, 11 clean blocks on the
       true phase in every case
     - 124 s
   * - top_copy_relock
     - Fails in all 6 cases, the copies' phase is never left after the loss
     - Pass, one loss by misses, one drop, 10 clean blocks on the true phase
       in every case
     - 82 s
   * - top_noisy_hold
     - Pass
     - Pass, 20 of 21 blocks uncorrectable, no loss of lock
     - 41 s
   * - top_fail_dist
     - Fails, rx_lock differs from the model
     - Pass, 3 drops at FAIL_DIST 0 and 3 at FAIL_DIST 2
     - 50 s
   * - top_fail_off
     - Pass
     - Pass
     - 45 s
   * - top_relock
     - Fails, the drop comes one block early
     - Pass, all 23 placements
     - 96 s

On the RTL with the change, every other FEC top-level entry of
``dv/tests.list`` passes as well, ``top_long`` over its 2,000 blocks and its
variants over 400. The one-magnitude runs ``top_zero_rows0`` to
``top_zero_rows7`` take 55 to 82 s each and need the same drops per start
row as the runs with drawn magnitudes. A Verilator build with the flags of
``make coverage`` ran ``top_copy_acquire``, ``top_copy_relock`` and
``top_noisy_hold`` on the same RTL, and all three pass, with 16 copy places
drawn by its own solver. The unit tests, the receiver's tests,
``make long`` and ``make coverage`` were not run on it.
