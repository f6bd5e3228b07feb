Interface specification
=======================

Imatra-TPC is one instance of a 64 Gb/s soft-decision product-code FEC
engine. Its receive path finds blocks in a stream of 160 LLRs per cycle,
decodes each block with up to three Chase-Pyndiah iterations and returns the
14,336-bit payload with a status word at a constant latency. Its transmit
path encodes a payload stream into coded blocks. Everything runs on one clock
of 400 MHz. The code, the block layout and the decoding arithmetic are given
in the chapter "Decoding algorithm". This chapter gives what you see at the
ports and registers.

A cycle is one period of ``clk``. "Accepted in cycle t" means sampled at the
rising edge that ends cycle t. Numbers in capitals are constants of
``rtl/include/imt_params.vh`` and ``rtl/include/imt_regmap.vh``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - The only clock
   * - presetn
     - in
     - 1
     - Register and counter reset, active low, asynchronous pin
   * - rx_rst_n
     - in
     - 1
     - Receive path reset, active low
   * - tx_rst_n
     - in
     - 1
     - Transmit path reset, active low
   * - psel, penable, pwrite
     - in
     - 1
     - APB3 control
   * - paddr
     - in
     - 12
     - APB3 byte address, bits 1..0 ignored
   * - pwdata
     - in
     - 32
     - APB3 write data
   * - prdata
     - out
     - 32
     - APB3 read data
   * - pready
     - out
     - 1
     - High in every access phase, low while the register domain is in reset
   * - pslverr
     - out
     - 1
     - Error response for an unmapped address or a write to a read-only one
   * - irq
     - out
     - 1
     - Level interrupt, OR of the sticky status bits enabled by the mask
   * - rx_in_valid
     - in
     - 1
     - A word of 160 LLRs is presented; there is no backpressure
   * - rx_in_llr
     - in
     - 800
     - LLR of lane i in bits 5i+4..5i, two's complement
   * - rx_in_erase
     - in
     - 8
     - Bit g erases lanes 20g..20g+19 of the same word
   * - rx_lock
     - out
     - 1
     - The framer is locked
   * - rx_out_valid
     - out
     - 1
     - A payload word is presented
   * - rx_out_data
     - out
     - 160
     - Payload word, payload bit 160w + i of the block in bit i
   * - rx_out_sob
     - out
     - 1
     - First word (word 0) of a block
   * - rx_out_eob
     - out
     - 1
     - Last word (word 89) of a block, with the status
   * - rx_out_status
     - out
     - 32
     - Block status, valid with rx_out_eob and zero otherwise
   * - tx_in_valid
     - in
     - 1
     - The payload source presents a word
   * - tx_in_ready
     - out
     - 1
     - The transmitter takes the presented word in this cycle
   * - tx_in_data
     - in
     - 160
     - Payload word, same layout as rx_out_data
   * - tx_in_sob
     - in
     - 1
     - The presented word is word 0 of the source's block
   * - tx_in_eob
     - out
     - 1
     - This ready cycle takes word 89 of a block
   * - tx_out_valid
     - out
     - 1
     - Coded word presented; high on every cycle once the path is running
   * - tx_out_data
     - out
     - 160
     - Coded stream, the earliest bit in lane 0

Lane i of a line word carries stream bit 160m + i of the m-th word, so lane 0
is the earliest bit. A 160-bit word holds one LLR per lane on receive and one
coded bit per lane on transmit. Block boundaries fall inside words. A block
holds 16,384 bits, so consecutive blocks start 64 lanes further on.

Payload words
-------------

On both sides a block's payload is a burst of 90 words. Words 0 to 88 are
full. Word 89 carries payload bits 14,240 to 14,335 in bits 0 to 95. Its bits
96 to 159 are zero on receive and ignored on transmit. Word i of a block on
transmit is word i of the same block on receive.

Receive path
------------

Framing
~~~~~~~

The framer works on the sign bits of the accepted LLR words. Stream
positions count the lanes of accepted words from the end of the receive
reset. The framer evaluates a marker at a position p by comparing the 64 sign
bits at p..p+63 with the alignment word (bit k of the word against position
p+k). It is a match when at most THRESHOLD bits differ.

Each position is evaluated once, when the word holding its last bit (p+63)
is accepted. The positions of one word are taken in ascending order, and the
words in the order they are accepted. This is the detection order used by
every rule below.

The framer has three states.

Hunt
    The first match in detection order becomes a candidate at position p. With
    LOCK_COUNT = 1 this locks at once, otherwise the framer verifies.
Verify
    The framer evaluates only the expected position e = p + 16,384n of the
    candidate. A match there raises the match count. When it reaches
    LOCK_COUNT the framer is locked, and the expected position is the start
    of a block. A miss returns to hunt, and the search continues with the
    positions after e.
Locked
    A block starts every 16,384 positions. Each block is framed whether its
    marker matches or not, unless it would overlap the previous framed block
    (below). A marker miss is flagged in the status of that
    block and counted. After UNLOCK_COUNT consecutive misses the block whose
    marker made the last miss is framed, completes, and is flagged lock-lost,
    and the framer returns to hunt with the positions after that block's
    start. A match resets the miss count.

The block at the position where the framer locks is the first one framed,
with two exceptions. It is not framed when it would start at or before the
last bit of the previous framed block, because framed blocks never overlap (this
happens when the framer relocks while a lock-lost block is still arriving).
It is not framed when the word holding its marker's last bit was accepted more
than FRM_SPLIT_MAX (4) cycles after the word holding its first bit, because
the block's first word has then already left the framer. In both cases the
framer is locked all the same, and framing starts with the first later block
of the grid that starts after the last bit of the previous framed block. That
is normally the next block, 16,384 positions on. A FRAMER write with
LOCK_COUNT at 1 just after a quality drop can also leave the next grid block
at or before the last bit of the lock-lost block (chapter "Framer and
conditioner", section "Cases the interface leaves open"), and framing then
starts 32,768 positions on. The marker of a grid block that is not framed is
checked and counted like any other, and a miss on it, or the last miss, flags
no block. Matches seen inside a block that is still arriving count toward lock
as usual.

rx_lock rises in cycle t + 4, where t is the cycle that accepted the word
holding the last bit of the marker that completed the lock. It falls in
cycle t + 4 of the marker that made the last miss, or in cycle R + 2 for a
drop by the decoder (below), where R is the cycle of the releasing block's
word 0. When a loss by misses and a new lock come from the same word,
rx_lock stays high, and both events are raised and counted.

Frame quality drop
~~~~~~~~~~~~~~~~~~

A wrong phase can match its marker in every block. This happens with an
all-zero payload, whose column parity rows 120, 124 and 127 repeat row 0,
alignment word included, and with a payload that carries a copy of the
alignment word at the same place in every block. The blocks framed at such a
phase fail decoding, or decode with their alignment field moved away from
the alignment word, and while the framer sits there the true phase matches
its marker in every block too. At the true phase a block in noise can also be
uncorrectable, but no other phase matches in every block unless the payload
repeats the marker.

While locked, the framer therefore also evaluates every position that is not
the marker position of a grid block, in detection order and with the ALIGN
and FRAMER values that it would use in hunt. A framed block has a rival when
one of these evaluations matched after the previous marker check of the
current lock and before the block's own marker check, which at most covers
the 16,383 positions before its marker. The evaluation that completes the
lock counts as a marker check, so the block framed at the lock position never
has a rival, and positions evaluated before the lock never count. When a
quality drop locks at once on a candidate evaluated before the drop, the
window opens at the drop.

The framer counts, in release order, the released blocks of its current lock
that had no marker miss, had a rival, and are uncorrectable or have a decoded
alignment field that differs from the alignment word in more than FAIL_DIST
bits. The alignment word and FAIL_DIST are the values that the block sampled.
Any other released block of the current lock resets the count. Blocks framed
before the current lock are ignored. When the count reaches FAIL_LIMIT (0
disables the rule), the framer drops lock between the input words accepted in
cycles R and R + 1, where R is the cycle of that block's word 0 on rx_out:

* the framed block still arriving at that point completes and is flagged
  lock-lost,
* the framer hunts, and its first candidate is the first match in detection
  order after the start of that block, among the markers already evaluated
  at that point, or failing that the first match found afterwards.

With LOCK_COUNT = 1 the framer locks at that candidate at once. The candidate
lies inside the block flagged lock-lost, or inside the block that ended with
the last accepted word, so its own block is never framed, and the first framed
block of the new lock starts 16,384 positions after the candidate. This holds
also when the candidate's block starts in the last word accepted before the
drop. A write to ALIGN_LO, ALIGN_HI or FRAMER that applies to the word
accepted in cycle R + 1 finds the framer locked again and leaves the new lock
in place.

So a wrong phase is left for the next phase in stream order. On a clean
channel an all-zero payload reaches the true phase after at most three drops,
and a payload with a copy of the alignment word at one place in every block
and random data elsewhere after at most one. The chapter "Framer
and conditioner", section "Cases the interface leaves open", settles which
block a drop flags, a drop that relocks at once, and lock changes in the
three words before a drop.

A random payload gives a rival by chance in about 4.5e-6 of the blocks at the
default THRESHOLD of 8, so uncorrectable blocks at the true phase near the
decoder's threshold do not drop lock. A THRESHOLD far above 8 makes chance
rivals common. A payload that repeats the marker gives a rival in every block
at the true phase as well, and so does every payload whose period divides 120
bits (all zeros, all ones, 0x55 fill), because column parity rows 120, 124 and
127 then repeat row 0. With such a payload, FAIL_LIMIT uncorrectable blocks in
a row drop lock at the true phase, as they do at a wrong phase. For an
all-zero payload at the default settings this gave 26 drops in 200 blocks at
an Eb/N0 of 4.0 dB and none at 4.2 dB. You can check the margins of another
alignment word, THRESHOLD, FAIL_DIST or FAIL_LIMIT with
``dv/py/drop_margin.py``, which ``make pycheck`` runs at the default settings.

A payload can also make another phase a valid block that carries the
alignment word. For example, a copy of the word at row 8, column 0 of an
otherwise all-zero payload makes the phase of row 127 an exact codeword with
the word in row 0. Every block framed there is clean and its payload is
wrong, so it is never counted and the phase is never left. No rule of the
framer can tell two valid framings of one stream apart. Such payloads must be
kept off the link, for example by a scrambler upstream.

Settings
~~~~~~~~

The framer evaluates the word accepted in cycle t with the values of the
ALIGN and FRAMER registers as written by APB accesses that completed in cycle
t or earlier, in every evaluation while it is not locked. A write to ALIGN_LO,
ALIGN_HI or FRAMER that completes in cycle c while it is not locked also
clears the candidate, so the evaluation of the word accepted in cycle c hunts
from the start. While locked it loads these values only in the evaluations
that check the marker of a block of the grid, framed or not, and the loaded
values apply to that check. The rival evaluations of the other positions
(section "Frame quality drop") use ALIGN and THRESHOLD as in hunt.

Every other receive setting (GAIN, FLOOR, ERASE_LIMIT, the mean table, the
alpha and beta tables, early termination, and the alignment word and FAIL_DIST
used for the alignment check and the quality drop) is sampled once per framed block, in the block-start cycle
S = t0 + FRM_DELAY (9), where t0 is the cycle that accepted the word holding the
block's first bit. The sampled values are those written by accesses that
completed in cycle S - 1 or earlier. A write completing in cycle S applies to
the next block. The block carries its sampled settings to the end, so a
register write never changes a block in flight.

Conditioning and decoding
~~~~~~~~~~~~~~~~~~~~~~~~~

Each framed block is conditioned, decoded and checked as the chapter
"Decoding algorithm" defines. Erased lanes keep their sign. The input code
-16 is treated as -15.

Release and latency
~~~~~~~~~~~~~~~~~~~

Let A be the cycle that accepted the word holding a framed block's last bit.
Word 0 of the block is presented on rx_out in cycle A + L_REL (316), and words
1 to 89 in the 89 cycles after it, one per cycle, with rx_out_valid high.
rx_out_sob is high with word 0 and rx_out_eob and the status with word 89.
Outside bursts rx_out_valid, rx_out_sob, rx_out_eob, rx_out_data and
rx_out_status are zero.

The latency is the same for every block whatever the valid gaps, lock losses,
erasures and register writes. Framed blocks are at least 102 cycles apart,
so bursts never overlap. Measured from the first bit of a gap-free block, word
0 comes L_REL + 102 or L_REL + 103 cycles later, at most 419.

Low confidence
~~~~~~~~~~~~~~

A block is low-confidence when the mean of its conditioned LLR magnitudes is
below FLOOR, when more of its positions were erased than ERASE_LIMIT, or when
at least 4 of its 128 columns hold 2 or more erased positions each. Such a
block is never clean, and its payload and the other status bits are output as
for any other block.

The default ERASE_LIMIT is 99, so a block with 100 or more erased positions is
low-confidence, as is one burst of 5 or more whole erase flags. In noise near
the decoder's threshold, blocks with one such burst that set no other rule
were decoded to a wrong codeword and reported clean in about 1 of 4,000, and
none of 30,000 blocks without erasures at the same point (chapter "Decoding
accuracy", section "Erasure bursts in noise"). The reset value lies below 131
because a block which the column rule leaves alone holds at most 131 erased
positions, so an ERASE_LIMIT of 131 or more flags no block that the column
rule does not.

The column rule flags a block whose erasures leave the column code unable to
correct. Every nonzero codeword of the product code has at least 4 columns of
weight 4 or more, and a codeword of weight 16 has exactly 4 rows at 4 columns.
When 4 columns hold 2 erased positions each, 8 of the 16 positions of such a
codeword can be erased. In noise, a few weak wrong signs among the other 8
can then lead the iterations to that neighbour of the sent block, which would
be reported clean. A burst that wipes two whole rows does this, with 2 erased
positions in every column.

One run of consecutive erased positions sets the column rule exactly when it
is longer than 131 positions. A block with one burst of 7 or more whole erase
flags (140 positions or more) is therefore low-confidence even when it decodes
correctly, whatever ERASE_LIMIT holds, while a burst of up to 6 flags (120
positions) is judged by ERASE_LIMIT alone. The column rule is a necessary
condition only. Erasures that set none of the rules cover at most 7 of the
16 positions of any weight-16 codeword, for any number of bursts, because the
20-lane groups of one block start at columns that are equal mod 4, so two
whole groups that share a column share 4 of them.

Note that a clean block can still carry a wrong payload, because in noise
the iterations can settle on another codeword, as with any decoder of this
code. Without erasures this was seen in 1 of 10,000 blocks at 4.2 dB. Erased
positions carry no evidence, so each burst that the rules leave unflagged
raises this rate. At 4.5 dB one run of 60 or 80 positions gave 1 or 2
wrong and clean blocks in 20,000 (same chapter and section). You can lower
ERASE_LIMIT to flag shorter bursts too, at the cost of flagging blocks that
decode correctly.

Pass tables
~~~~~~~~~~~

You can set the ALPHA and BETA tables anywhere in their register range. A
position that no test pattern examined gets beta only when its reliability
is above 0 (chapter Decoding algorithm, section SISO lane), so the many
positions of a line that an erasure burst wiped keep reliability 0 through
the row pass, and the column passes fill them in. Raised tables therefore
cannot pull a block with one erasure burst onto a wrong codeword.
``make pycheck`` checks this on the bit-exact model with clean blocks at LLR
magnitude 4 and one burst of 100 to 256 bits: the reset tables in 150 blocks
and 25 flat tables (alpha_m from 8 to 16, beta_m from 8 to 24, the same on
every pass) in 40 blocks each gave no wrong codeword, and the check fails on
any. Before the rule, flat tables with alpha_m x beta_m of 160 or more gave up
to 22 in 40.

Status word
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - clean
     - All 256 syndromes zero, alignment check passed, not lock-lost, not
       low-confidence
   * - 1
     - uncorrectable
     - At least one of the 256 syndromes is nonzero
   * - 2
     - lock_lost
     - The block straddles a loss of lock
   * - 3
     - marker_miss
     - The block's marker did not match
   * - 4
     - low_confidence
     - Block mean below FLOOR, erased positions above ERASE_LIMIT, or at
       least 4 columns with 2 or more erased positions each (section Low
       confidence)
   * - 5
     - align_error
     - The decoded alignment field differs from the alignment word
   * - 8..6
     - passes
     - Passes run, 3 to 6
   * - 23..9
     - corrected
     - Positions where the decisions differ from the input hard decisions
   * - 31..24
     - sequence
     - Framed-block count since the receive reset, modulo 256, from 0

Error cases
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - Input code -16
     - Treated as -15
   * - Erase flag
     - Its 20 LLRs get magnitude 0 and keep their sign
   * - Marker miss while locked, fewer than UNLOCK_COUNT in a row
     - Block framed, marker_miss set, the block may still be clean
   * - Last of UNLOCK_COUNT consecutive misses
     - That block completes at the old position, lock_lost set, never clean
   * - Not locked
     - Nothing is framed and nothing is output
   * - Decoder fails
     - Decisions are output, uncorrectable set
   * - FAIL_LIMIT blocks in a row with matching markers and a rival, each
       uncorrectable or with a decoded alignment field more than FAIL_DIST
       bits off
     - Lock dropped, the block arriving is flagged lock-lost
   * - Wholly erased block
     - low_confidence set, never clean
   * - Block of zero LLRs
     - low_confidence set while FLOOR is 1 or more
   * - Transmit underrun
     - Zeros sent, counted, sticky interrupt bit, transmitter resynchronizes
   * - APB access to an unmapped address
     - pslverr, read data zero, no effect

Transmit path
-------------

The transmitter builds each block from 90 payload words, the alignment word
and the code's parity, and sends the coded blocks back to back from the end
of its reset, block bit 0 of the first block in lane 0 of the first word with
tx_out_valid high. tx_out_valid rises once after the reset ends and then stays
high. The alignment word of a block is the ALIGN value at the cycle that takes
its word 0, which for a held word is the cycle that takes and holds it.

A cycle with tx_in_ready high is a payload slot. Slots are numbered 0 to 89
within the block they fill, from the end of the reset, and tx_in_eob is high
in slot 89. The transmitter keeps the source in step with its blocks through
tx_in_sob, in two states.

In step
    A slot takes the presented word when tx_in_valid is high and tx_in_sob
    agrees with the slot (high in slot 0, low elsewhere). A slot without
    tx_in_valid is an underrun: the word is taken as zeros, counted, and the
    transmitter goes out of step. A word whose tx_in_sob disagrees is a sync
    error, counted, and the transmitter goes out of step and treats the word
    as below.
Out of step
    The transmitter sends zeros. It takes and discards presented words
    without tx_in_sob. It takes a word with tx_in_sob and holds it, and
    tx_in_ready then stays low until slot 0 of the next block, which uses the
    held word, and the transmitter is in step again. A word with tx_in_sob
    taken in slot 0 is used at once.

After tx_rst_n the transmitter is out of step, so a source starts by
presenting its word 0 with tx_in_sob. Underruns are counted only in step.

Registers
---------

Registers are 32 bits at word addresses. Unused bits read as zero and ignore
writes. Reads have no side effects. An access to an address not listed gets
pslverr with read data zero and no effect. A write to a read-only register
gets pslverr and has no effect.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0x494D5401
   * - 0x004
     - CTRL
     - RW
     - 0: early termination enable (1)
   * - 0x008
     - ALIGN_LO
     - RW
     - Alignment word bits 31..0 (0x6C47F902)
   * - 0x00C
     - ALIGN_HI
     - RW
     - Alignment word bits 63..32 (0xB5D38A1E)
   * - 0x010
     - FRAMER
     - RW
     - 5..0 THRESHOLD (8), 11..8 LOCK_COUNT (3), 15..12 UNLOCK_COUNT (5),
       19..16 FAIL_LIMIT (4), 26..20 FAIL_DIST (4). A LOCK_COUNT or
       UNLOCK_COUNT written as 0 is stored as 1. A FAIL_LIMIT of 0 is
       stored as 0 and disables the quality drop. A FAIL_DIST of 64 or more
       leaves only uncorrectable blocks to count.
   * - 0x014
     - COND
     - RW
     - 4..0 GAIN in 1/8 (8), 11..8 FLOOR (1), 30..16 ERASE_LIMIT (99)
   * - 0x018
     - STATUS
     - RO
     - 0: rx_lock, 1: transmitter in step
   * - 0x01C
     - IRQ_STATUS
     - RW1C
     - Sticky events: 0 lock acquired, 1 lock lost, 2 uncorrectable block,
       3 low-confidence block, 4 transmit underrun, 5 transmit sync error
   * - 0x020
     - IRQ_MASK
     - RW
     - Enables of the IRQ_STATUS bits (0)
   * - 0x024
     - CNT_CTRL
     - WO
     - 0: snapshot, 1: clear. Reads as zero.
   * - 0x040 + 4n
     - COUNT[n]
     - RO
     - Counter snapshots, n = 0..10, in the table below
   * - 0x100 + 4i
     - MEAN[i]
     - RW
     - i = 0..15: 4..0 clip bound (min(31, 8 + 2i)), 12..8 beta scale in
       1/16 (16)
   * - 0x140 + 4(m-1)
     - ALPHA[m]
     - RW
     - m = 1..5: 4..0 alpha_m in 1/16 (8, 8, 10, 10, 12)
   * - 0x160 + 4(m-1)
     - BETA[m]
     - RW
     - m = 1..5: 4..0 beta_m (8, 10, 12, 14, 16)

A register write takes effect at the end of the cycle whose access phase
completes it. Interrupt events set their IRQ_STATUS bits in the cycle after
they happen. A write of 1 clears a bit, and an event in the same cycle as the
clear wins. irq is registered and follows IRQ_STATUS and IRQ_MASK one cycle
later.

Counters
~~~~~~~~

The counters run all the time and saturate at 0xFFFFFFFF. Software reads
snapshots: a write with CNT_CTRL bit 0 copies every counter into its COUNT
register at once, so a set of reads is consistent. Bit 1 clears the counters
after the copy. An event in the cycle of the clear is counted after it.

The erase flags of an input word accepted in cycle t are counted in the
snapshot of a CNT_CTRL write whose access phase is in cycle t + 2 or later,
and in no snapshot taken earlier. A read of ERASE_FLAGS after that snapshot
returns them.

.. list-table::
   :header-rows: 1

   * - n
     - Counter
     - Counts
   * - 0
     - BLOCKS_OUT
     - Blocks released, at word 89
   * - 1
     - CLEAN
     - Released blocks with clean set
   * - 2
     - UNCORR
     - Released blocks with uncorrectable set
   * - 3
     - CORR_BITS
     - Sum of the corrected field of released blocks
   * - 4
     - MARK_MISS
     - Released blocks with marker_miss set
   * - 5
     - LOCK_LOSS
     - Losses of lock, by misses or by the quality drop
   * - 6
     - LOW_CONF
     - Released blocks with low_confidence set
   * - 7
     - ERASE_FLAGS
     - Erase flags set on accepted receive words, summed
   * - 8
     - TX_BLOCKS
     - Transmitted blocks, counted at their slot 89
   * - 9
     - TX_UNDERRUN
     - Underruns in step
   * - 10
     - TX_SYNC_ERR
     - Sync errors in step

Resets
------

Each reset pin passes through a two-flop synchronizer that asserts and
releases on rising edges. A pin sampled low at the edge ending cycle k puts
its domain in reset from cycle k + 2. A pin sampled high at the edge ending
cycle j lets the domain run from cycle j + 2, the first cycle in which a port
of that domain accepts a transfer. The clock must run during a reset.

presetn
    Resets the registers, the sticky bits and the counters to their reset
    values, holds pready low and ignores APB accesses. The datapaths keep
    running. A block already started keeps the settings it sampled, and the
    defaults apply from the next sample point.
rx_rst_n
    Resets the framer, the conditioner, the buffers, the decoder and the
    output. Blocks in flight are dropped without output, rx_out_valid and
    rx_lock are low, and input words are ignored. Stream positions, the
    framed-block sequence and the first block's mean-table entry restart.
tx_rst_n
    Resets the transmitter. tx_in_ready and tx_out_valid are low, the slot
    and block count restart, and the transmitter is out of step.

Each reset acts alone. The counters keep their values through rx_rst_n and
tx_rst_n. A transmit event (TX_BLOCKS, TX_UNDERRUN, TX_SYNC_ERR or its
interrupt) that is still on its way to the registers when tx_rst_n takes
effect can be lost. A block that the transmitter closes with zeros, after an
underrun or at a held word 0, is counted up to 120 cycles after it closes, so
a transmit reset in that time can drop its count.

Concurrent events
-----------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - Table or setting write and a block-start cycle S
     - The write applies to the next block
   * - IRQ_STATUS clear and an event on the same bit
     - The bit stays set
   * - Counter clear and an event
     - The counter holds the one event
   * - Erase flags, a marker miss and a table write
     - Independent: each applies by its own rule
   * - Framer setting write while hunting and a match in the same word
     - The new settings evaluate that word, the old candidate is dropped
