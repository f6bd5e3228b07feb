Framer and conditioner
======================

The framer (``imt_rx_framer``) finds the alignment word in the sign bits of
the receive stream, tracks lock and marks the framed blocks on a copy of the
stream that it delays by a fixed 9 cycles (FRM_DELAY). The conditioner
(``imt_llr_cond``) turns each LLR of that stream into a sign and a 4-bit
magnitude, sums the magnitudes of each framed block and looks up the next
block's clip bound and beta scale. The rules that you see at the ports are given in the chapter
"Interface specification", section "Receive path". This chapter describes how
the two units meet them.

Framer structure
----------------

.. code-block:: text

    rx_in --> input stage --> distance search (2 stages) --> candidate search
                  |                                               |
                  |                          lock state <---------+
                  |                              | block marks, 1 stage
                  +------> delay line, stages 1 to 9 <-----+--> frm_*
                                                 ^
    fb_* ---------------> quality drop ----------+ (drop, rx_lock, events)

The framer is built from one module per part.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``imt_rx_framer_line``
     - Input stage, search window, settings carried with each word, mark
       register and the delay line
   * - ``imt_rx_framer_search``
     - Distance of the window to ALIGN at the 160 offsets, match bits
   * - ``imt_rx_framer_cand``
     - Three searches of the match bits, shadow candidate selection and the
       shadow record
   * - ``imt_rx_framer_pick``
     - One search: first and second match above a bound
   * - ``imt_rx_framer_lock``
     - Hunt, verify and lock states, the tracker of the arriving block and
       the block marks
   * - ``imt_rx_framer_quality``
     - Rival queue, feedback count, quality drop, ``rx_lock`` and the lock
       events

Every accepted word moves down a plain shift register of 9 stages, valid bit
included, so the latency is 9 cycles whatever the valid gaps. The delay line
carries no decision. Block marks (``sob``, ``eob``, lanes, flags and epoch)
are registered once after the decision and written into it from stage 5 on,
at the word that holds the marked bit.

The search looks at a window of 223 sign bits: the last 63 lanes of the
previous accepted word and the 160 lanes of the current one. Window offset j
is stream position 160m - 63 + j of word m, so the 160 offsets are exactly
the positions whose last bit lies in the current word. The first word after
the receive reset has no previous word, and its offsets below 63 are masked.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - input
     - Word accepted at the edge that ends cycle t
   * - t + 1
     - 1
     - Window, XOR with ALIGN, two 32-bit distance counts per offset
   * - t + 2
     - 2
     - Sum of the two counts against THRESHOLD, 160 match bits
   * - t + 3
     - 3
     - Searches, state update, block marks decided
   * - t + 4
     - 4
     - Block-start lane formed from the marked offset, marks into the delay
       line. ``rx_lock``, ``ev_lock_acq`` and ``ev_lock_lost`` for the word of
       cycle t
   * - t + 9
     - 9
     - The word on ``frm_*``

Register values are read in cycle t + 1, which is the first cycle in which a
write that completed in cycle t shows on ``cfg_*``. A ``cfg_framer_write``
pulse that finds no word in stage 1 is held for the next accepted word.

Decision stage
--------------

The state machine takes one word per cycle. It holds one tracked position as
a count of accepted words and a window offset, and every accepted word counts
it down. A block is 102 words and 64 lanes long, so the position 16,384 on
from offset j is offset j + 64 after 101 further words, or offset j - 96
after 102 when j is 96 or more.

.. list-table::
   :header-rows: 1

   * - State
     - Tracked position
     - Work in a word
   * - Hunt
     - A lower bound, or none
     - First match above the bound becomes the candidate
   * - Verify
     - The expected marker
     - Match raises the count, miss returns to hunt above it
   * - Locked
     - The next block's marker
     - Marks the block start, checks the marker, counts misses

Search trees run beside the state machine on the match bits of the word.
One covers the whole word, and two search above a bound: the tracked offset,
and the shadow candidate, taken from its held copy or, when none is held,
from the record of the previous cycle. Each gives the first and the second
match, with the marker position one block on. The state machine only selects
among them, so the hunt that follows a miss in the same word costs no extra
stage. A quality drop selects among finished results and never reaches the
bound of a search, because it arrives late in the cycle. The held and the
recorded shadow bounds are both registers, so the choice between them is made
at the start of the cycle.

The state machine tests its tracked position in the same way. The marker bit
at the offset, the count that makes the marker due and the comparisons of the
offset with the end of the previous block are made for the tracked offset and
for the shadow candidate apart, and the drop selects among the finished
tests. The 160-way lookup of the marker bit thus never waits for the drop.

Each bound is held twice, as an offset and as a 160-bit thermometer with
bit i set for every offset above it, and a search masks the match bits with
the thermometer. The thermometer of the position one block on is taken from
the prefix OR of the search by a fixed shift, so no comparator or encoder
lies between a bound register and the next one. The first and second matches
come from two prefix chains that run side by side. The lock rules that
compare the first match with the end of the previous block are masks from
offset 0, so they are tested on the masked match bits directly. The marks
carry the offset of a block start, and the lane is formed from it in the
stage after the decision. The checker asserts that every held thermometer
matches its offset.

A block start lies in the marker's word or, for offsets below 63, in the
previous accepted word. In the locked state the start is marked when that
word passes stage 3. The first block of a lock is only known at its marker
word, so its start is written back into the delay line at stage 5 + a, where
a is the number of cycles between the two words. With a at most
FRM_SPLIT_MAX (4) the word is still inside the framer, because the marks
enter the delay line at stage FRM_DELAY - FRM_SPLIT_MAX.

A second tracker follows the end of the framed block that is arriving. It
marks ``eob`` with the block's flags and keeps the lane of the last end for
one more word. A block is framed only when its start lies after that end,
and this holds for the block starts of the locked grid as well.

While locked, the framer keeps the first match after the current block start
as a shadow candidate with its own expected position. It is recorded one
cycle after its word to keep the search trees off the decision path, and the
next decision merges it first. A quality drop turns the shadow into the
candidate, or hunts above the block start when there is none. When the drop
falls between a start that was marked one word ahead and its marker word, the
hunt waits for that word and searches it above the marker offset. That word
is always the next accepted one, so the wait never counts down. ``make
formal`` proves this for the lock module with all of its inputs free.

Rival matches
-------------

While locked, the state machine keeps one rival bit for the window that ends
at the next marker check. It takes the match bits of each word from the same
search that the hunt uses, so the rival evaluations see ALIGN and THRESHOLD as
they are in that word. A word without a marker check adds any of its 160
match bits. In the word of a marker check, the matches below the marker lane
close the window and the matches above it open the next one. Both sets are
masks of the tracked offset's thermometer, so they start from registers and
cost an OR tree of 160 inputs. A drop that takes the shadow candidate moves
the tracked offset before the word, so the same masks are also reduced with
the shadow's thermometer, and the drop, which arrives late, selects between
the two finished bits.

When the framer locks in a word, the new window holds only the matches above
the lock lane. After a verify that is the thermometer mask again. After a hunt
it is the second match of the search that found the lock, which the candidate
trees already give. A drop that relocks at once clears the window before its
word, because the candidate's marker was evaluated earlier.

At a marker check of a framed block the closed window is stored with the
block's end mark, as the marker miss is. The block framed at the lock position
stores 0, which ``make formal`` proves for the lock module. The marker check
of a grid block that is not framed discards its window.

Quality feedback
----------------

The output unit sends one ``fb_valid`` pulse for every released block, in
cycle R of its word 0, with the block's epoch on ``fb_epoch``. ``fb_fail`` is
high when the block had no marker miss and is uncorrectable (status bit 1) or
decodes its alignment field more than FAIL_DIST bits off the alignment word,
both taken from the settings that the block sampled. The framer counts the
pulses with ``fb_fail`` high whose block had a rival, and any other pulse of
the current lock resets the count. A pulse whose epoch is not that of the
current lock is ignored, since its block was framed before the lock.

The rival bit stays in the framer. At each end mark it is pushed into a queue
of 5 entries, and each registered ``fb_valid`` pops the oldest entry. This
works because every framed block is released exactly once, in framing order,
at a constant latency, so the oldest entry always belongs to the released
block. An entry lives from the end mark (cycle A + 4, where A accepts the
block's last word) to the cycle after R. Framed blocks are at least 102 cycles
apart, so 5 entries hold every block for a release latency of up to 480
cycles after the last bit, well above the 316 cycles used. The queue was
chosen over carrying the bit with the block through the conditioner,
iteration control and output unit, because it changes only the framer and one
line of the output unit, and its one assumption is an invariant that the
schedule checker already asserts. The framer checker asserts that the queue
never overflows or runs dry, that its head equals the rival bit of the oldest
unreleased block, and that every ``fb_valid`` has a framed block waiting with
the same epoch. Note that the framer unit testbench must therefore send
exactly one pulse per framed block, in order.

``fb_valid`` in cycle R is registered and counted in cycle R + 1 against the
lock and epoch of the state machine. The count reaching FAIL_LIMIT lowers
``rx_lock`` and pulses ``ev_lock_lost`` in cycle R + 2. The drop then travels
down three stages and reaches the state machine in cycle R + 4, ahead of the
word of cycle R + 1, so it falls between the words of cycles R and R + 1. Any
lock acquisition or loss in between cancels it, and a miss that ends the same
lock while the drop is in flight is not counted twice.

Cases the interface leaves open
-------------------------------

The framer behaves as follows where the chapter "Interface specification"
does not decide.

* A block is never framed when its start is at or before the last bit of the
  previous framed block, including the case where the two are the same bit.
* A quality drop flags the framed block whose first word has been accepted
  and whose last word has not. When the last accepted word ends a block
  exactly, no block is flagged and the hunt starts above that block's start.
* A quality drop with LOCK_COUNT at 1 and a shadow candidate locks again at
  once. ``rx_lock`` then falls in cycle R + 2 and rises in cycle R + 5, with
  ``ev_lock_acq`` in cycle R + 5. The first framed block of the new lock is
  the one 16,384 positions after the candidate. The candidate's own block is
  never framed, even when it starts in the last word accepted before the
  drop and that word is still in the delay line. The candidate is the first
  match after the start of the block that the drop flags, and its marker has
  already been evaluated, so it lies inside that block (or inside the block
  that ended exactly with the last accepted word). Framing it would make two
  framed blocks overlap, which the interface forbids, and cutting the
  flagged block short would break the rule that every framed block yields
  one output block. The flagged block completes with ``lock_lost`` set, and
  the positions from its end up to the next framed block are not output.
* A settings write that applies to the first word after a quality drop does
  not stop the drop from taking the shadow candidate. With LOCK_COUNT above 1
  the write then clears the candidate, because the framer verifies and is not
  locked, and the hunt starts from that word. With LOCK_COUNT at 1 the framer
  is locked again before the word, so the write leaves the new lock in place.
* The quality count uses the lock state of the words accepted up to cycle
  R - 3. A lock change in the words of cycles R - 2 to R can therefore move
  the fall of ``rx_lock`` by up to two cycles.
* The fail limit in use is the one loaded at the last marker check.
* A block start of the locked grid is not framed when it lies at or before
  the last bit of the previous framed block. This happens when a settings
  write applies to the first word after a quality drop that fell between a
  block start marked one word ahead and its marker word. The write restarts
  the hunt at the start of that word, and with LOCK_COUNT at 1 a match below
  the marker offset locks at once, inside the block that the drop flagged.
  That match's own block is not framed, and the next grid block, 16,384
  positions on, still starts inside the flagged block, so it is not framed
  either. Framing starts with the grid block after it. The marker of the
  unframed block is checked and counted like any other, and a miss on it, or
  the last miss, flags no block.

Conditioner pipeline
--------------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - S
     - input
     - ``frm_*`` word. In a ``frm_sob`` word GAIN, FLOOR, ERASE_LIMIT and
       the mean table are sampled, and the lanes from ``frm_sob_lane`` on use
       the new gain
   * - S + 1
     - 1
     - Sign and magnitude per lane, erased lanes set to 0, and the lane masks
       of the block that ends in the word and the block that starts in it
   * - S + 2
     - 2
     - Sums of masked magnitudes and erased lanes per 20-lane group, each a
       balanced tree of pairwise adds, and the erased lanes of each part
       rotated onto the 128 columns
   * - S + 3
     - 3
     - ``cnd_*`` word, block totals, column counts, mean, low-confidence flag
       and table entry with ``cnd_eob``

The lane masks are formed in cycle S from ``frm_sob_lane``,
``frm_eob_lane`` and the next state of the open-block flag, and registered
beside the magnitudes. The group sums therefore start from registers and
never wait for a lane comparison.

The column rule of the low-confidence flag counts the erased positions of
each column. Lane i of a word lies in column (i + p) mod 128, where p is the
column of lane 0. For the part of a word that starts a block, p is
-``frm_sob_lane`` mod 128. For the part that ends a block, p is
127 - ``frm_eob_lane`` mod 128, because the last bit of a block is in column
127. In the other words p comes from a register that is loaded at each block
start and advances by 32 (160 mod 128) with every valid word. Each part of a
word takes p from its own lane mark, because the next block can start anywhere
after the end of the last one.

Stage 2 rotates lanes 0 to 127 and lanes 128 to 159 of each part by p, each
in a 128-bit rotator of seven mux levels, so a column gets at most two hits
from one part. Stage 3 adds the hits of the ending part to a 2-bit count per
column that saturates at ERASE_COL_DEPTH (2), and restarts the counts with the
starting part in the word of a block start. The sum of a count and its two
hits can reach 4, so it is formed one bit wider and saturated before it is
stored. In the block-end word a tree of saturating adds counts the columns
whose count reaches 2, stopping at ERASE_COL_COUNT (4). The tree has seven
levels of 3-bit adds and shares the stage with the 15-bit erased total. The
count holds 0 to ERASE_COL_DEPTH and a tree node 0 to ERASE_COL_COUNT, and
both widths are derived from these constants. The counts and p are reset with
the receive reset.

Note that an erase flag covers 20 lanes and p moves by 32, so inside a block
the column runs that an erase flag hits start at columns that are equal
mod 4. The counts are then equal within each set of 4 such columns, and the
number of erasure-full columns is a multiple of 4 at any depth, unless an
erased group is cut by the block start or end. A test of exactly 3 full
columns must therefore place a block boundary inside an erased group. For the
same reason a single run of whole erase flags is a multiple of 20 positions
long, and runs of 131 and 132 positions, on either side of the column rule,
occur only where a block boundary cuts a group.

The settings sampled in cycle S take effect at stage 3 of the same word, after
the block that ends in that word has been closed with its own settings. The
clip bound and beta scale come from the table of the block's own start, at the
entry that the previous block's mean selected. After the receive reset that
entry is 15. Lanes outside a framed block carry the last sampled gain and are
not counted.

Verification
------------

Both units have a testbench of their own with a reference model written from
the chapters "Interface specification" and "Decoding algorithm". The models
work on stream positions and blocks, not on the pipeline, and compare every
output cycle by cycle. Bound checkers carry the assertions.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - framer
     - Stream phases that put the marker at all 160 offsets, LOCK_COUNT 1
       at every seventh phase with valid gaps, split markers with 0 to 6
       idle cycles, a marker copy in the payload, markers at distance 7 to
       10, a false candidate whose verify misses below a true marker in the
       same word, mid-block slips with lock and unlock counts of 1, 3, 5 and 15,
       ALIGN written while hunting, reset in mid-block, all-zero blocks
       started at each of the 128 rows with feedback at 120 release delays,
       a FRAMER write in the first word after each of those drops with
       LOCK_COUNT 1 and 2, failing feedback of the seven other epochs
       before that of the current one, and a drop right after a block start
       marked one word ahead, with a FRAMER write on the next word and a
       marker copy just before the start, at UNLOCK_COUNT 1 and 2. The last
       case fails unless a grid block was left unframed, missed its marker
       and, at UNLOCK_COUNT 1, lost the lock. The test fails unless a drop has
       relocked on a candidate that starts in the last accepted word. The
       feedback model sends one pulse per framed block and sets ``fb_fail``
       from the decoded alignment distance against the default FAIL_DIST of
       4, with 0 at the true phase and 6 at a wrong phase of an all-zero
       block, or fails every block as a noisy true phase does. The rival
       cases fail every block of a true phase and place marker copies
       nowhere, before the lock and below its lane in its word, above the
       lock lane, below and above the grid lane of a marker word, and inside
       a block. Each fails unless the drop comes on the block that the rule
       names, or not at all. A block framed four locks before the current
       one fails with a rival after a chain of relocks and must be ignored
   * - cond
     - The code -16, gains 0 to 3, erasures on every group and across block
       ends, block means on each table boundary and one below, erased counts
       at and over the limit, exactly 4 erasure-full columns in blocks that
       start at lanes 0, 37, 90 and 159, each followed by a block with fewer,
       three full columns beside columns of one, single erasure runs of 131
       and 132 positions cut by the block start and by the block end at four
       block starts each, runs split across two blocks (131 and 129, 132 and
       128, 128 and 132, 129 and 131, 132 and 148), runs of 120 and 140
       inside the block, runs of 384 at the block start and end and of 400
       inside the block, a run of 131 against limits of 131 and 130, settings
       changed on random cycles, reset in mid-block. The model also fails any
       block whose erased groups no block boundary cuts and whose number of
       erasure-full columns is not a multiple of 4
   * - framer checker
     - Marks on valid words, starts and ends in turn, 16,384 positions per
       block, starts at least 102 cycles apart, one-hot late-start and record
       selects, nonzero counts, drops only while locked, thermometer bounds
       equal to their offsets, a start marked one word ahead and a pending
       hunt both due in the next word, one feedback pulse per framed block
       in order with its epoch, a one-hot write into the rival queue, no
       overflow or underflow and the queue head against the checker's own
       queue. Cover points for a grid block start that is not framed, a miss
       on its marker and a loss on it, a counted rival and a full queue
   * - cond checker
     - Erased lanes at 0, sign kept, one owner per lane, registered lane
       masks equal to the block marks of their word, block sums in range,
       the count width that ERASE_COL_DEPTH needs, column counts at most
       ERASE_COL_DEPTH and equal after every word to a count that the checker
       keeps from its own block position, the column rule against that
       count, the column of lane 0 after a block start and at a block end

The synthesis results of both units are given in the chapter
"Implementation", section "Results". The units have not been laid out.
