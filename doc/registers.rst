Register unit
=============

The register unit (imt_regs) is an APB3 slave with zero wait states. It holds
the settings, the sticky interrupt status and mask, and eleven 32-bit event
counters with their snapshot registers. The addresses, fields and reset values
are listed in the chapter "Interface specification", section "Registers", and
the C header ``sw/imt_regs.h`` gives the same map to software.

Access timing
-------------

The unit decodes ``paddr`` in every cycle and registers the result, so in the
access phase the select comes from a flop and the read data is an AND-OR of
register outputs. You see the following at the ports:

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - pready
     - High in every access phase while the register domain is out of reset,
       low in every other cycle
   * - pslverr
     - High with pready for an unmapped address or a write to ID, STATUS or a
       COUNT register
   * - prdata
     - The selected register as it is in the access cycle, during a read
       access phase only, and zero in every other cycle

A write takes effect at the end of its access cycle, so a read in the next
transfer returns the new value. Bits 1 and 0 of ``paddr`` are ignored. A
FRAMER write with LOCK_COUNT or UNLOCK_COUNT equal to 0 stores 1 in that field.
FAIL_LIMIT and FAIL_DIST are stored as written, so a FAIL_LIMIT of 0 reads back
as 0 and turns the quality drop off, and FAIL_DIST reads back all seven bits,
also values of 64 and more.

Each completed write to ALIGN_LO, ALIGN_HI or FRAMER raises
``cfg_framer_write`` for one cycle, in the cycle after the access. The new
values are on the ``cfg_*`` outputs from that same cycle. The settings leave
the unit live, and the receive and transmit units sample them at their own
block starts. FAIL_DIST leaves on ``cfg_fail_dist`` and is sampled with the
alignment word in the block-start cycle, into the block's record in the
iteration controller, which hands both to the output unit with the readout.

Interrupt
---------

The other units report events as one-cycle pulses. An event sets its
IRQ_STATUS bit at the end of the cycle in which it is pulsed. A write of 1 to
a bit clears it, and an event on the same bit in the access cycle of that
write leaves the bit set. ``irq`` is a flop that holds the OR of IRQ_STATUS
and IRQ_MASK of the previous cycle, so an event shows on ``irq`` two cycles
after its pulse when its mask bit is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - 0
     - ``ev_lock_acq``
   * - 1
     - ``ev_lock_lost``
   * - 2
     - ``ev_blk_out`` with uncorrectable set in ``ev_blk_status``
   * - 3
     - ``ev_blk_out`` with low_confidence set in ``ev_blk_status``
   * - 4
     - ``ev_tx_underrun``
   * - 5
     - ``ev_tx_sync_err``

Counters
--------

Every counter adds its increment at the end of each cycle and stops at
0xFFFFFFFF. Block counters take their increment from the status word that
``ev_blk_status`` carries with ``ev_blk_out`` (one block, or the corrected
field for CORR_BITS). ERASE_FLAGS adds ``ev_erase_count``, from 0 to 8.

A write to CNT_CTRL with bit 0 set copies all counters into the COUNT
registers at the end of the access cycle. The copy holds the counts up to the
cycle before the access, and an event pulsed in the access cycle is counted
after the copy. With bit 1 set, every counter is loaded with the increment of
the access cycle instead of its sum, so an event in that cycle is kept. You
can set both bits in one write to read and restart the counters without
losing an event. The COUNT registers hold their values until the next
snapshot.

Reset
-----

``presetn`` reaches the unit through its own two-flop synchronizer. While the
synchronized reset is low, every register, sticky bit, counter and snapshot
holds its reset value, ``pready`` and ``irq`` are low and accesses are
ignored. An access whose access phase is in the first cycle after the reset
ends completes in that cycle. The decoded select register has no reset,
because it is reloaded from ``paddr`` in every cycle and used only in an
access phase.

Verification
------------

The unit testbench (``dv/units/regs``) compares the unit with a cycle-by-cycle
model of these rules, written from the specification, and checks every
response, every ``cfg_*`` output and ``irq`` in every cycle. It runs the
directed cases below with random events in between.

.. list-table::
   :header-rows: 1

   * - Case
     - What is checked
   * - Reset values
     - Every mapped register after reset and again at the end
   * - Masks
     - All-ones and random writes to every RW register, zero counts, byte
       address bits ignored
   * - FRAMER fields
     - FAIL_DIST at 0, 1, 4, 5, 16, 63, 64 and 127 with its neighbours written at
       random, FAIL_LIMIT at 0, and LOCK_COUNT and UNLOCK_COUNT at 0, each
       read back and seen on ``cfg_fail_dist`` and the other ``cfg_*``
       outputs
   * - Errors
     - Writes to read-only registers, reads and writes of unmapped addresses
   * - Back-to-back
     - 200 random transfers with no idle cycle between them
   * - Sticky bits
     - Clear and event in one cycle, mask on each bit, ``irq`` timing
   * - Counters
     - Snapshot and clear with events in the access cycle
   * - Saturation
     - CORR_BITS driven past the top by 262,148 blocks of 16,384 corrected bits,
       then every counter from a preload near the top (plusarg
       ``+preload_counters``, which deposits the value from the testbench)
   * - Reset in traffic
     - presetn asserted during transfers and events, then an access whose
       access phase is the first cycle after the reset
