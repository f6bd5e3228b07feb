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
       quality drop, settings sampled at S, conditioning, block mean and
       mean-table entry, decoding with early termination, status, payload,
       release cycle A + L_REL and the ``rx_lock`` timeline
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
     - SNR, erasure bursts, valid gaps, slips, false markers, marker
       corruption, table and framer writes, and resets of each domain,
       crossed at random with a table write timed on an erased word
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
       three quality drops, and must end with the framer locked on the true
       phase.
   * - top_zero_mag4
     - The same from every ninth start row at the testbench's clean input
       magnitude of 4, where the decoded field of a wrong phase is only 6
       bits off
   * - top_fail_dist
     - Noisy blocks at 3.75 dB with FAIL_DIST 0 and FAIL_LIMIT 1, then at
       3.5 dB with FAIL_DIST 2 and FAIL_LIMIT 2. The model predicts the drops
       and the hunts that follow, and at least one block must have field
       errors within FAIL_DIST.
   * - top_fail_off
     - FAIL_LIMIT 0 with FAIL_DIST 0 on noisy blocks at 3.5 dB, and
       FAIL_LIMIT 0 on an all-zero payload locked at a wrong phase. rx_lock
       rises once and never falls, no block is flagged lock-lost, and
       LOCK_LOSS and the lock-lost interrupt bit stay 0.
   * - top_relock
     - LOCK_COUNT 1 and FAIL_LIMIT 1 on an all-zero payload locked at its
       row 127 copy, 23 cases. The input is held so that the drop falls in
       the words around the end of wrong-phase block 3 or the start of block
       4 at 13 lane positions, with and without idle cycles at the drop. The
       model decides what is framed and flagged, and it must frame the block
       at the next marker one block on.
   * - top_resets
     - Each reset alone in traffic, a register read timed to complete in
       cycle j + 2 after presetn is sampled high in cycle j, and a transmit
       reset that leaves word 0 held while ALIGN is written
   * - top_regs
     - Reset values, read-back, ``pslverr``, W1C, mask and ``irq``,
       snapshots and clear against the model
   * - top_long
     - 2,000 back-to-back blocks in loopback (DR7). Every framed block comes
       out once, in order, at latency L_REL, with the status of an
       error-free block and the payload of the next transmitted block. The
       variants below change the settings.
   * - top_erasure
     - Clean blocks, each with one erasure burst of 1 to 256 bits at a random
       place, all reported clean with the sent payload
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

The long run takes its settings from ``+settings``, and each variant is a
test of its own so that they run in parallel.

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
fails when a point it requires was not hit.

.. list-table::
   :header-rows: 1

   * - Point
     - Required by
   * - lock, lock_lost_by_misses, verify_miss
     - top_corners
   * - lock_inside_previous_block
     - top_review, top_relock
   * - quality_drop
     - top_zero_rows0 to top_zero_rows7, top_zero_mag4, top_fail_dist
   * - quality_count
     - top_fail_off
   * - quality_within_dist
     - top_fail_dist
   * - quality_drop_candidate_in_history
     - top_relock
   * - tie_least_reliable, llr_most_negative
     - top_corners
   * - erase_flags
     - top_corners, top_erasure
   * - low_confidence
     - top_review
   * - corrected
     - top_noisy
   * - reset_apb_in_traffic, reset_rx_in_traffic, reset_tx_in_traffic
     - top_resets, top_review
   * - align_write_in_hold
     - top_resets
   * - counter_checked
     - top_regs

The points passes_3 to passes_6, frame_offset classes, clean_payload_sent,
table_write_with_erasure and rx_reset_cuts_burst are counted and printed for
every run.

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

Every top-level test below was run on seeds 1, 2 and 3, once from the
four-state start and once from a random start state of ``imt_top``. The
tests were run on a shared 8-core machine under heavy load, so the times
are long.

.. list-table::
   :header-rows: 1

   * - Test
     - Four-state start
     - Random start
   * - top_smoke, top_noisy, top_latency, top_corners
     - Pass
     - Pass
   * - top_review, top_review2, top_erasure, top_random, top_regs
     - Pass
     - Pass
   * - top_resets
     - Fail
     - Fail

top_resets fails on every seed because the block that uses a held word 0
carries the ALIGN value written after the cycle that took the word, where
the specification asks for the value in that cycle. In the random-start runs
the bound checkers also fail at the first clock edge, before the reset pins
have passed the synchronizers, so the simulator exits with an error although
the testbench reports none.

In top_review2 every start row ended on the true phase. Row 0 needed no
quality drop, rows 9 to 117 needed three and row 126 needed one.

.. list-table::
   :header-rows: 1

   * - Test
     - Blocks out
     - Cycles
     - Wall time (s)
     - Cycles/s
     - Result
   * - top_long
     - 2,008
     - 206,249
     - 2,939
     - 70
     - Pass
   * - top_long_s1
     - 2,007
     - 206,349
     - 2,800
     - 74
     - Pass
   * - top_long_s2
     - 593
     - 61,451
     - not measured
     - not measured
     - Stopped early, no error
   * - top_long_s3
     - 2,010
     - 206,251
     - 2,960
     - 70
     - Pass
   * - top_long_s4
     - 2,006
     - 207,275
     - 2,940
     - 70
     - Pass

The four long runs ran in parallel with the rest of the regression. In
Verilator, top_smoke, top_regs and top_noisy pass on seed 1. top_smoke took
13.9 s of wall time and 1.7 s of CPU time for its 1,411 cycles.
