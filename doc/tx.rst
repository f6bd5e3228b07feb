Transmitter
===========

The transmitter (``imt_tx``) turns the payload stream on ``tx_in`` into coded
blocks on ``tx_out``. It takes one payload word per slot, assembles 120-bit
information rows, encodes up to two rows per cycle and sends the coded rows
through a row FIFO and a line gearbox that fills every cycle. The port rules
are given in the chapter "Interface specification", section "Transmit path".
This chapter describes how the unit meets them.

Structure
---------

.. code-block:: text

    tx_in --> step keeping --> row assembler --> two parity matrices --> row FIFO --> line gearbox --> tx_out
                                                        |                   ^
                                                        v                   |
                                                 128 column encoders -------+ rows 120..127

The unit works in operations. A block is 94 operations: 90 word slots and
then 4 parity pairs. An operation is issued in one cycle and passes through
three register stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Contents
   * - 0 (issue)
     - Slot and word-phase counters, step keeping, the payload port
   * - 1
     - The slot's word (payload, held word or zeros), row assembly
   * - 2
     - One or two information rows, both parity matrices
   * - 3
     - Coded rows, column encoders, push into the row FIFO

A row pushed at the end of stage 3 can leave the FIFO in the next cycle, four
cycles after its operation was issued.

Row assembly
~~~~~~~~~~~~

Row 0 begins with the 64-bit alignment word, so word w starts at information
bit 64 + 160w. Three words hold 480 bits, which is exactly four rows, and the
rows that a word completes depend only on w mod 3:

.. list-table::
   :header-rows: 1

   * - w mod 3
     - Rows completed
     - Bits kept for the next row
   * - 0
     - 1 (64 kept bits and word bits 0..55)
     - word bits 56..159 (104)
   * - 1
     - 2 (104 kept bits and word bits 0..15, then word bits 16..135)
     - word bits 136..159 (24)
   * - 2
     - 1 (24 kept bits and word bits 0..95)
     - word bits 96..159 (64)

Word 89 is in phase 2 and completes row 119 with its bits 0..95. In the cycle
that issues slot 0 the kept bits are loaded with the alignment word
(``cfg_align``), so the alignment word of a block is the ALIGN value in the
cycle of its slot 0.

Encoders
~~~~~~~~

Each parity matrix computes the 8 check bits of one row as XOR trees over
the 120 message bits. Bits 0..6 use the syndrome columns h_j of
``imt_code_tables.vh`` and bit 7, the overall parity, uses the parity of
h_j plus the message bit itself, so no tree depends on another. The checks of
x^6 down to x^0 go to columns 120..126 and the overall parity to column 127.

The 128 column encoders hold 8 bits each. A coded row r adds, in every column
where it has a 1, the 8 coefficients of message position r, and two rows are
absorbed per cycle. Columns 120..127 therefore also encode the row checks,
and the eight parity rows are codewords by linearity. After row 119 the four
parity operations push rows 120 and 121, then 122 and 123, and so on, and the
last one clears the column encoders so that row 0 of the next block can
follow in the next cycle.

Rates and pacing
----------------

At one word per cycle the payload completes 4 rows every 3 cycles, and a
block's 94 operations take 94 cycles. The line needs 1.25 rows per cycle
(5 rows every 4 cycles), which is 128 rows every 102.4 cycles. The
transmitter therefore throttles the issue of operations, and so
``tx_in_ready``, by the row FIFO level.

A credit counter holds the rows issued and not yet popped by the gearbox,
including rows still in stages 1 to 3. An operation is issued in a cycle only
when the credit was at most 10 at the end of the previous cycle, so a
two-row operation always fits into the 12-row FIFO. Because credit counts
rows in the pipeline, the FIFO must also hold up to 5 rows in flight on top
of the rows that keep the gearbox fed. A cycle model of this pacing keeps
between 4 and 7 rows in the FIFO in steady state, with the credit at most 11. Issue does
not depend on the source, because a slot without a usable word still
produces a row of zeros, so the line never waits for the payload.

In steady state slot 0 of consecutive blocks is 102 or 103 cycles apart, and
every block takes exactly 90 payload slots. A source that presents a word in
every cycle is therefore never starved and never underruns.

The gearbox sends 160 bits per cycle from the rows at the FIFO head. It keeps
0, 96, 64 or 32 bits of the last row in that order, popping two rows when it
keeps none and one row otherwise.

Step keeping
------------

The transmitter keeps the source in step with its blocks through
``tx_in_sob``. It has three states.

.. list-table::
   :header-rows: 1

   * - State
     - Slot behaviour
     - Leaves when
   * - In step
     - Ready is high. A word whose sob agrees with the slot is used.
     - No valid (underrun, to out of step), or sob disagrees (sync error, to
       out of step, or to holding when sob is high)
   * - Out of step
     - Ready is high. Words without sob are discarded and zeros are sent.
     - A word with sob is taken: in slot 0 it is used at once (to in step),
       in any other slot it is held (to holding)
   * - Holding
     - Ready is low. The rest of the block is sent with zero payload.
     - Slot 0 of the next block uses the held word (to in step)

Note that ready stays low in that slot 0 as well, because the slot takes the
held word and not the word on the port. The source sees ready again in slot
1, where it presents its word 1. Slot counting continues while ready is
masked, so ``ev_tx_block`` still pulses in slot 89 of a held block, and the
alignment word of the block that starts with the held word is the ALIGN value
in the cycle that took and held the word.

Only the payload is replaced by zeros out of step. Every block still carries
its alignment word and parity, so a receiver stays locked.

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - ev_tx_block
     - Pulse in the cycle of slot 89 of every block
   * - ev_tx_underrun
     - Pulse in an in-step slot without ``tx_in_valid``
   * - ev_tx_sync_err
     - Pulse in an in-step slot whose ``tx_in_sob`` disagrees
   * - st_tx_in_step
     - High while in step
   * - tx_in_eob
     - High in slot 89 when ready is high

Reset
-----

``rst_n`` is the synchronized ``tx_rst_n``. Let cycle 0 be the first cycle
with ``rst_n`` high, which is cycle j + 2 when the pin is sampled high at the
edge that ends cycle j.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 0
     - ``tx_in_ready`` is high and slot 0 of the first block is issued. The
       transmitter is out of step, so a word with ``tx_in_sob`` is used at once.
   * - 4
     - Row 0 of the first block is in the FIFO
   * - 6
     - The gearbox starts, with 4 rows in the FIFO
   * - 7
     - ``tx_out_valid`` rises with block bit 0 in lane 0, and stays high

So ``tx_out_valid`` rises 7 cycles after the first cycle out of reset, or 9
cycles after the edge that samples the pin high. The start is fixed because
the production of rows does not depend on the source. While ``rst_n`` is low,
``tx_in_ready``, ``tx_out_valid``, ``tx_out_data`` and the events are zero.

Verification
------------

The unit testbench (``dv/units/tx/tb_tx.sv``) drives the payload port from a
source class and predicts every block with a step-keeping model and an
encoder of its own, which divides by g(x) bit by bit. It compares
``tx_out_data`` bit for bit with the encoded blocks, checks every event and
``tx_in_eob`` in its cycle, and checks that ``tx_out_valid`` rises in cycle 7
and never falls. The bound checker (``dv/checkers/imt_tx_checker.sv``) covers
reset, the handshake, FIFO overflow and underflow, the credit bound and a
one-hot check on every mux select.

The test runs these phases in order:

* a source that starts 37 to 96 cycles after reset,
* 200 blocks at full rate, each with exactly 90 words, 102 or 103 cycles
  apart, with no underrun and the output never behind by more than 2 blocks,
* alignment word changes in the cycle of slot 0, in the next cycle and at
  random,
* underruns in slots 0, 1, 2, 3, 44, 88 and 89,
* short blocks (1, 50 and 89 words), long blocks (91 and 92 words) and a
  block without ``tx_in_sob``,
* three resets in mid-traffic, with word 0 presented in the first cycle out
  of reset,
* 300 random blocks with gaps, wrong lengths, missing sob, an idle source and
  alignment changes.

With ``+tx_dump=FILE`` the test writes every checked block for
``dv/py/check_encoder.py``.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``tb_tx``, seeds 1 to 5
     - Pass, about 770 blocks checked per seed
   * - ``check_encoder.py`` on the 205 blocks of seed 4 with the default
       alignment word
     - Pass
