Block buffer and decoding schedule
==================================

The block buffer (``imt_blk_buf``) keeps every framed block from its
reception to its release, and the iteration controller (``imt_iter_ctl``)
decides when each part of it moves. A block is written row by row into an
input-buffer slot as it arrives, copied into the C array of its context by the
load engine, decoded in six passes that read and write the working block
through the SISO lanes, read out two rows per cycle by ``imt_out`` and
released from the output buffer at a fixed delay after its last input bit.
Block b uses context b mod 2, input-buffer slot b mod 2 and output-buffer
slot b mod 2.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Contents
     - Organization
   * - Input buffer
     - Two blocks of C, 5 bits per position
     - Ten ``fakeram7_64x256`` macros behind ``imt_ram_sp``, one 2,560-bit
       word holds four rows, slot s at words 32s to 32s + 31
   * - Working block (two)
     - C (5 bits), R (6 bits), dec and h per position
     - 16 banks of 16 tiles, tile (i, j) of 8 x 8 positions in bank
       (i + j) mod 16 at entry i
   * - Output buffer
     - Two blocks of information bits
     - One ``fakeram7_64x256`` per slot, word k holds rows 2k and 2k + 1

C is stored as sign and 4-bit magnitude and R as sign and 5-bit magnitude. In
a row-word of the input buffer, position 128q + c (row 4w + q, column c)
occupies bits 5(128q + c) + 4 to 5(128q + c), sign on top. Inside a tile the
position in local row r and column c has index 8r + c, and C is kept as two
half tiles (rows 0 to 3 and rows 4 to 7) because the load writes four rows at
a time.

Because tile (i, j) sits in bank (i + j) mod 16, a row group touches entry g
of every bank and a column group touches entry (k - g) mod 16 of bank k. Every
group access therefore reads or writes one tile per bank, and a 16-tile
rotation by g puts the tiles in line order. Each bank is the module
``imt_blk_bank``, which holds its tiles as arrays of 16 entries with one read
per port per cycle, so a simulation evaluates only the entries addressed.

Data arrays have no reset and are never read before they are written. Every
valid, count and ownership bit is reset by ``rst_n``.

Row assembler
-------------

The conditioned stream carries 160 positions per valid cycle with block
boundaries inside words. The assembler keeps a 512-position staging word and
a fill point f. The running block's lanes of a word are rotated up by f and
merged above the fill point. When the fill point passes 512 the row-word is
complete and goes to a write register, and the lanes left over start the next
row-word. A word with ``cnd_sob`` starts the new block at position 0 by
shifting its lanes down by ``cnd_sob_lane``. A word can end one block and
start the next (the end at the lower lane), in which case the ending block
completes its last row-word and the new block starts in the same cycle.

A block fills a row-word every 3.2 valid cycles, so the write register is
used at most once in three cycles. The assembler counts the row-words written
to each slot, and the load engine reads these counts.

Load engine
-----------

The load engine copies each block, in order, from its input-buffer slot into
C of its context, one row-word (four rows) per cycle. It reads row-word w of
block b in a cycle when all of the following hold:

* the assembler has written row-word w,
* the iteration controller reports row group w/2 of the context as free,
* reception does not write the input buffer in that cycle.

Reception writes have priority and are never held back, so the load gets at
least two of every three cycles. The read data arrives in the next cycle and
is written into four rows of C at the end of that cycle, and ``ld_done``
follows one cycle after the last row-word. With the context free, row-word 31
of a block is written into the input buffer in cycle A + 12, read in A + 13
and written into C in A + 14, and ``ld_done`` is high in cycle A + 15, where
A is the cycle that accepted the word holding the block's last bit.

Lane ports
----------

The iteration controller drives ``wb_rd_ctx``, ``wb_rd_col`` and
``wb_rd_group`` from the same registers as ``siso_in_ctx``, ``siso_in_col``
and ``siso_in_group``. The block buffer reads the working block
combinationally from them, so the lane inputs are valid in the cycle the
group is issued. Lane l carries row 8g + l in a row pass and column 8g + l in
a column pass, with position j along the line at bit 128l + j. In pass 1
(``wb_rd_c_as_r``) the R inputs carry C with a zero top magnitude bit.

The write side takes ``siso_out_*`` and writes at the end of the cycle in
which the lane outputs appear. The tags choose what is written.

.. list-table::
   :header-rows: 1

   * - Pass
     - Written
   * - 1, 2
     - R
   * - 3, 4, 5
     - R, h and dec
   * - 6
     - dec

Readout port
------------

A readout request (``ro_rd_en``, ``ro_rd_ctx``, ``ro_rd_pair``) is
registered, and dec and h of rows 2k and 2k + 1 are read combinationally in
the next cycle. Row 2k is returned in bits 127 to 0 and row 2k + 1 in bits
255 to 128, with column c at bit c of its row. The data reflects every write
made up to the edge that ends the request cycle.

Decoding schedule
-----------------

The iteration controller runs a free-running grid of 16-cycle slots from the
end of the receive reset. Slots alternate between context 0 and context 1, so
each context owns one slot every 32 cycles. In a slot its owner issues one
group per cycle, groups 0 to 15, or nothing.

A block loaded into its context is admitted at the first slot of that context
that starts after ``ld_done`` and after the pass 6 slot of the block before it
in the context. Pass 1 starts at T, the first cycle of that slot, and pass m
at T + 32(m - 1). The slot decision is made in the cycle before the slot, and
it sees ``ld_done`` of the same cycle, so T is at least A + 16.

Per-block settings are sampled into one of four block records. The cycle of
``frm_sob`` captures ``cfg_early_term``, ``cfg_align``, ``cfg_alpha`` and
``cfg_beta``. The cycle of ``cnd_eob`` captures the clip bound, the flags and
the epoch, and computes the five lane betas min(31, (beta_m x scale + 8) >> 4)
so that no multiply sits on the slot decision.

.. list-table::
   :header-rows: 1

   * - Point
     - Cycle
   * - Last row-word written into the input buffer
     - A + 12
   * - ``ld_done``
     - A + 15
   * - Pass 1, first group issued
     - T, with T - A in 16 .. 47
   * - Pass m, first group issued
     - T + 32(m - 1)
   * - Pass 6, last write
     - T + 191
   * - ``ro_start``
     - T + 190
   * - Readout pair k returned
     - T + 192 + k
   * - ``rel_start``
     - A + L_REL - 4

Early termination
~~~~~~~~~~~~~~~~~

The termination monitor folds each group of ``siso_out_dec`` into 128 cross
syndromes {q, s}, one per position along the line, and restarts on group 0.
Lane l of group g contributes the syndrome column of line 8g + l, so the same
logic gives the column syndromes of a row pass and the row syndromes of a
column pass. The zero test includes the group on the output in that cycle.
The last group of pass m leaves the lanes in cycle T + 32m - 1, which is the
cycle of the slot decision for pass m + 1. When the block sampled early
termination, m is 3, 4 or 5 and all 128 syndromes are zero, the remaining
passes are not issued and the block reports m passes. The context keeps its
slots until the pass 6 slot has passed, so readout and release do not move.

Readout and release
~~~~~~~~~~~~~~~~~~~

``ro_start`` is raised in cycle T + 190 with the block's context, output slot,
passes run, sampled alignment word, flags, epoch and sequence number, so that
the first pair requested by ``imt_out`` returns in T + 192. The release timer
is started by ``cnd_eob`` in cycle A + 11 and raises ``rel_start`` in cycle
A + L_REL - 4, whatever the decoding did. A receive reset clears every
context, record and timer, so blocks in flight are dropped without output.

Interface between the two units
-------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Width
     - Meaning
   * - wb_rd_ctx
     - iter_ctl
     - 1
     - Context read by the lanes in this cycle
   * - wb_rd_col
     - iter_ctl
     - 1
     - Column group (even pass)
   * - wb_rd_group
     - iter_ctl
     - 4
     - Group read in this cycle
   * - wb_rd_c_as_r
     - iter_ctl
     - 1
     - Pass 1, the lanes take C as R
   * - ld_free_ctx0, ld_free_ctx1
     - iter_ctl
     - 5
     - Row groups of C the load may overwrite in the context, 0 to 16
   * - ld_done
     - blk_buf
     - 1
     - A block's load finished, one-cycle pulse
   * - ld_done_ctx
     - blk_buf
     - 1
     - Context of that block

The free count of a context is 16 while no block in it will read C again
(idle, after the last C read of pass 5, or after termination), g while pass 5
reads row group g, and 0 otherwise, also while a loaded block waits for
admission.

Release latency bounds
----------------------

T - A lies between 16 and 47. The lower end is the load latency of 15 plus
the slot decision. The upper end adds the wait of up to 31 cycles for a slot
of the context. The block before it in the context does not add to this. Its
pass 6 slot ends by T(b-2) + 192, at most A + 35, and its pass 5 reads the
last row group of C by T(b-2) + 143, at most A - 14, which leaves the load
enough cycles to keep T - A within 47. The iter_ctl test checks this at every
phase of the slot grid.

Let W be the delay of ``imt_out`` from a returned pair to the write of its
output-buffer word (1 cycle). The two bounds are:

* Lower bound. Block b writes its last output-buffer word (word 59) in
  T + 192 + 59 + W and must finish before the release cycle A + L_REL - 4
  with T - A = 47, so L_REL >= 47 + 256 + W + 1 = 304.
* Upper bound. Block b presents word 89 in A + L_REL + 89, and block b + 2
  writes its first word in T(b+2) + 192 + W. With A(b+2) - A(b) = 204 and
  T - A = 16 this needs L_REL + 89 < 204 + 16 + 192 + W, so
  L_REL <= 322 + W = 323.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Lower bound
     - 304
   * - Upper bound
     - 323
   * - L_REL (``IMT_L_REL``)
     - 316
   * - Valid range of W with L_REL = 316
     - 1 to 13
   * - First-bit latency, largest
     - L_REL + 103 = 419

The lower bound is checked by ``a_obuf_full`` (every release finds its slot
fully written) and the upper bound by ``a_obuf_reuse`` (no write to a slot
from its release until word 89 has left). ``a_ta_range`` checks that every
block meets 16 <= T - A <= 47, and an initial assertion checks that
``IMT_L_REL`` lies inside the bounds computed from these parameters. With
the unit testbench's output model, L_REL = 303 and 324 fail these
assertions, and 304 and 323 pass.

Assertions
----------

The bound checker ``imt_sched_checker`` carries the schedule relations.

.. list-table::
   :header-rows: 1

   * - Relation
     - Assertions
   * - A slot is owned by one context or idle
     - a_slot_group, a_slot_hold, a_slot_swap, a_slot_owner, a_ctl_select,
       a_col_orient, a_pass_order
   * - A load write never reaches rows the departing block still reads
     - a_load_rows
   * - Pass 1 never starts before its load finishes
     - a_load_first
   * - The readout of block b ends before block b + 2 writes dec
     - a_ro_order, a_ro_dec, a_ro_slot
   * - An output-buffer slot is rewritten only after its block streamed out
     - a_obuf_reuse, a_obuf_full
   * - Releases are in order and never overlap
     - a_rel_gap, a_rel_alternate
   * - L_REL lies between its two bounds
     - initial bound check, a_ta_range, a_obuf_full, a_obuf_reuse
   * - Framed blocks are at least 102 cycles apart
     - a_sob_gap, a_eob_gap
   * - One access per cycle on a one-port RAM
     - a_ibuf_port, a_obuf_port
   * - Every group access touches each tile once
     - a_rd_skew, a_rd_row, a_wr_skew, a_wr_row

The bound checker ``imt_blk_buf_checker`` carries the block buffer's own
relations. It is bound to every instance of ``imt_blk_buf``, so it runs in the
blk_buf and iter_ctl unit tests and in every top-level test. It reads the
bank enables of bank 0 of each context, which every bank of that context
shares.

.. list-table::
   :header-rows: 1

   * - Relation
     - Assertions
   * - The load writes one half tile of one context, the one it read
     - a_ld_sel_onehot, a_ld_sel_target
   * - A lane write reaches one context, with the fields its pass writes
     - a_lane_wr_onehot, a_lane_wr_pass
   * - The readout returns the context and pair requested
     - a_ro_sel
   * - A load write reaches only row groups that its context had freed in
       the cycle the row-word was read
     - a_ld_rows_free0, a_ld_rows_free1
   * - Reception writes win the input-buffer port and are never held back,
       the load reads only in the other cycles, and the port is idle
       otherwise
     - a_ibuf_one_request, a_ibuf_write_wins, a_ibuf_load_read, a_ibuf_idle
   * - An output slot is read or written by one port at a time
     - a_obuf_sel_onehot
   * - An output slot is rewritten only after its block has streamed out,
       and no word is read that was not written since its last read
     - a_obuf_reuse_stream, a_obuf_reuse_word, a_obuf_read_written

The rows that a departing block still reads are known to the block buffer
only through the free counts. The schedule checker's ``a_load_rows`` checks
the pass reads themselves at the top level.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - blk_buf
     - Blocks at random lane offsets and valid gaps through reception and
       load, C read in pass 1 form and in both orientations, R, dec and h
       written in one orientation and read back in the other, the readout
       port, rows not yet freed keeping the old block while the load trails
       the departing block's pass 5, a load latency of A + 15 when the
       context is free, and the output-buffer macros against a reference
       held in the testbench
   * - iter_ctl
     - The real block buffer with an abstract 16-stage SISO and output unit,
       random block spacings from 102 cycles with reacquisition gaps,
       decisions that converge at each pass with early termination on and
       off, settings sampled at the block start, lane parameters, pass
       starts at T + 32(m - 1), readout at T + 190 with the decisions of the
       last pass run, release at exactly A + L_REL - 4, a receive reset
       under traffic, and gap-free bursts at every phase of the slot grid so
       that blocks 204 cycles apart reach T - A = 16 and 47, with the
       checker bound in
