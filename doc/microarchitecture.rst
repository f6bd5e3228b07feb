Microarchitecture
=================

The receive path is a chain of units on one clock. The framer and the
conditioner pass each accepted word on at a fixed delay. The block buffer
stores each framed block, copies it into one of two working blocks and serves
the SISO lanes, which the iteration controller drives on a fixed grid of
slots. The output unit reads the decisions, checks them and releases the
payload at a fixed delay after the block's last input bit. The transmit path
and the registers are separate units.

.. code-block:: text

    rx_in --> imt_rx_framer --> imt_llr_cond --> imt_blk_buf: input buffer (SRAM)
                  ^                                   | load, 4 rows per cycle
                  | quality feedback                  v
                  |                       imt_blk_buf: working blocks 0 and 1
                  |                          8 lines |  ^ 8 lines       | 2 rows
                  |                                  v  |               v
                  |                              imt_siso        imt_out --> rx_out
                  |                                  ^               |  ^
                  |                           imt_iter_ctl           v  |
                  +------------------------------------------  imt_blk_buf: output buffer (SRAM)

    tx_in --> imt_tx --> tx_out            APB --> imt_regs --> settings, counters, irq

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - imt_rx_framer
     - Marker search at 160 offsets, hunt, verify and lock, block marks, flags,
       quality drop, fixed delay line
   * - imt_llr_cond
     - Requantization, erasure, block mean, erased positions per column,
       low-confidence flag, mean table
   * - imt_blk_buf
     - Row assembler, input buffer, load engine, two working blocks in banked
       registers, output buffer, RAM wrappers
   * - imt_siso
     - Eight lanes of 16 stages and the parameter pipeline beside them
   * - imt_iter_ctl
     - Slot grid, block admission, pass sequencing, per-block settings,
       early termination, readout and release timers
   * - imt_out
     - Syndromes, corrected count, alignment check, payload extraction, status,
       release gearbox
   * - imt_tx
     - Payload gearbox and step keeping, row and column encoders, row FIFO,
       line gearbox
   * - imt_regs
     - APB3 slave, settings, counters, sticky status and interrupt

Blocks are numbered b = 0, 1, 2, ... in framing order from the receive reset.
Block b uses working block (context) b mod 2, input-buffer slot b mod 2 and
output-buffer slot b mod 2.

Timing chain
------------

.. list-table::
   :header-rows: 1

   * - Point
     - Cycle
   * - Word holding block b's last bit accepted
     - A
   * - The word on the framer output (frm_eob)
     - A + 9
   * - The word on the conditioner output (cnd_eob)
     - A + 12
   * - Load of block b finished
     - A + e, with e given by the load engine
   * - Pass 1 starts (first slot of the context after the load)
     - T, with T - A in e .. e + 31
   * - Pass 6 written back
     - T + 191
   * - Readout of the decisions, 2 rows per cycle
     - T + 192 .. T + 255
   * - Word 0 on rx_out
     - A + 316

The release delay L_REL must lie between two bounds. The output-buffer slot
must be fully written before the release reads it, with T - A at its largest.
Block b must have streamed out of its slot before block b + 2 writes it, with
A(b+2) - A(b) = 204 and T - A at its smallest. The block buffer chapter
states both bounds with the final pipeline depths, and both are asserted.

Internal interfaces
-------------------

Framer stream
    A word accepted in cycle t appears on ``frm_*`` in cycle t + 8 with
    ``frm_valid`` high. ``frm_sob`` marks the word holding the first bit of a
    framed block and ``frm_sob_lane`` its lane. ``frm_eob`` marks the word
    holding the last bit and ``frm_eob_lane`` its lane, with the block's
    ``frm_lock_lost``, ``frm_marker_miss`` and ``frm_epoch``. One word can end
    one block and start the next, the end at the lower lane. The cycle of
    ``frm_sob`` is the block-start cycle S in which every receive setting is
    sampled.
Conditioned stream
    The same words three cycles later on ``cnd_*``, with C as sign and 4-bit
    magnitude per lane. With ``cnd_eob`` come the block's low-confidence flag,
    its clip bound and beta scale, and the framer flags.
SISO
    Inputs are captured at the edge ending cycle t, and outputs come from the
    16th register in cycle t + 16 with their control tags. The write into the
    working block happens at the edge ending that cycle.
Readout
    ``ro_start`` in cycle X carries the block's context, output slot and
    status fields. imt_out requests row pair k (rows 2k and 2k + 1) in cycle
    X + 1 + k, and imt_blk_buf returns dec and h of that pair in the next
    cycle, reflecting every write made up to the edge ending the request
    cycle.
Output buffer
    One 64 x 256 single-port RAM per slot. Word k holds the information bits
    of rows 2k (bits 119..0) and 2k + 1 (bits 239..120), for k = 0..59. Read
    data comes one cycle after the request. A slot is never read and written
    in the same cycle.
Release
    ``rel_start`` in cycle Y with the output slot puts word 0 on rx_out in
    cycle Y + 4. imt_out raises ``fb_valid`` in that cycle with the block's
    quality result and epoch, and raises ``ev_blk_out`` with the status in the
    cycle of word 89. The framer pairs each ``fb_valid`` with the rival bit of
    the oldest framed block not yet released, so releases must stay in
    framing order.

Schedule relations
------------------

The following hold by construction and each is carried by an assertion:

* a slot is owned by one context or idle,
* a load write never reaches rows that the departing block still reads,
* pass 1 never starts before its load finishes,
* the readout of block b ends before block b + 2 writes dec,
* an output-buffer slot is rewritten only after its block has streamed out,
* releases are in order and never overlap,
* L_REL lies between its two bounds,
* framed blocks are at least 102 cycles apart.
