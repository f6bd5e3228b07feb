Receiver registers
==================

The register unit (imt_crx_regs) is the receiver's APB3 slave. It owns a 4 KB
address space with zero wait states and holds the settings, the status view
of the datapath, seven saturating event counters with an atomic snapshot, the
sticky interrupt status with its mask, and the host access to the equalizer
taps. Every setting is written into a pending copy and reaches the datapath
through a committed copy at a word boundary, so a word is always processed
with one consistent set of settings. The C header ``sw/imt_crx_regs.h`` and
``rtl/include/imt_crx_regmap.vh`` give the same map.

A cycle is one period of ``clk``. "Accepted in cycle t" means sampled at the
rising edge that ends cycle t. A word's tag is its index counted from the
release of the datapath reset, modulo 2^16, as the chapter "Receiver
microarchitecture" defines it.

Access timing
-------------

The unit decodes ``paddr`` in every cycle and registers the result, so the
select used in the access phase comes from a flop and the read data is an
AND-OR of register outputs. Bits 1 and 0 of ``paddr`` are ignored.

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - pready
     - High in every access phase (psel and penable high) while the register
       domain is out of reset, low in every other cycle
   * - pslverr
     - High with pready for the error cases listed below
   * - prdata
     - The selected register as it is in the access cycle, during a read
       access phase without error; zero in every other cycle
   * - irq
     - A flop holding the OR over the bits of IRQ_STATUS AND IRQ_MASK of the
       previous cycle

A write takes effect at the end of its access cycle, so a read in the next
transfer returns the new value. An access gets pslverr, and then has no
effect and reads as zero, when it is:

* a read or write of an address that the table below does not list,
* a write to a read-only register (ID, TAP_DATA, STATUS, PILOT_STATUS, FREQ,
  NOISE, COUNT[n]),
* a write to TAP_INDEX with a value above 35,
* a write to CMD with bit 1 (TAP_LOAD) set while the committed FREEZE
  (``cfg_freeze``) is 0 in the access cycle. The whole write is refused, so a
  RESTART bit in the same write is ignored too.

Register map
------------

RW registers read back the pending copy, which is the value last written.
Bits not listed read as zero and are ignored on write.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0x43525801
   * - 0x004
     - CTRL
     - RW
     - 0 HOLD_CMA (0), 1 FREEZE (0)
   * - 0x008
     - CMD
     - W, reads pending
     - 0 RESTART, 1 TAP_LOAD. Writing 1 makes the command pending, writing 0
       has no effect. A read returns the commands still pending, so a bit
       reads 0 again once its command is committed
   * - 0x00C
     - INPUT
     - RW
     - 15..0 LOS_THRESH, word power below which loss of signal is flagged
       (320), 22..16 SAT_LIMIT, saturated samples a word may hold unflagged
       (4)
   * - 0x010
     - FREQ_INIT
     - RW
     - 23..0 FREQ_INIT, two's complement phase increment per symbol (0).
       A value beyond -2097152..2097152 (CRX_NCO_LIMIT) is stored as the
       nearer limit
   * - 0x014
     - FREQ_LOOP
     - RW
     - 3..0 FREQ_GAIN, right shift of the detector term (3), 7..4
       SLOPE_GAIN, right shift of the slope term (4), 31..16 FD_THRESH,
       detector magnitude below which the loop holds (64).
       A SLOPE_GAIN written as 0 or 1 is stored as 2 (CRX_SLOPE_GAIN_MIN),
       because the locked loop has a gain of about 2.62 / 2^SLOPE_GAIN and
       applies each update two intervals after its own, which is stable
       only for a gain below 1 (chapter "Frequency unit", section
       "Frequency loop")
   * - 0x018
     - PHASE
     - RW
     - 7..0 BPS_LIMIT, outlier ratio to the running mean in 1/32 (96)
   * - 0x01C
     - PILOT
     - RW
     - 7..0 LANE_MARGIN, pilot-lane margin in 1/64 (32), 9..8 SLIP_CONFIRM
       (2), 15..12 LOSS_LIMIT (4).
       A SLIP_CONFIRM or LOSS_LIMIT written as 0 is stored as 1
   * - 0x020
     - ACQ_WORDS
     - RW
     - 15..0 CMA_WORDS (8192), 31..16 SYNC_TIMEOUT (1024)
   * - 0x024
     - ACQ_TIMEOUT
     - RW
     - 15..0 ACQ_TIMEOUT (24576). Keep it above 2 CMA_WORDS + 632, so that
       after a singularity the new CMA phase and a lane search fit before the
       timeout re-initializes the taps
   * - 0x028
     - ADAPT
     - RW
     - 3..0 MU_CMA (8) and 7..4 MU_DD (7), step exponents of the CMA and
       decision-directed updates (a larger value is a smaller step), 10..8
       U_LOG2 (3), 31..16 CMA_RADIUS (13517, which is 13.2 L^2). A U_LOG2
       written above 4 is stored as 4
   * - 0x02C
     - DEMAP
     - RW
     - 7..0 LLR_GAIN in 1/16 (16), 11..8 PRIOR (0)
   * - 0x030
     - TAP_INDEX
     - RW
     - 5..0 index 9f + k of the tap that TAP_DATA shows (0)
   * - 0x034
     - TAP_DATA
     - RO
     - Applied tap k of filter f selected by TAP_INDEX: 11..0 I, 27..16 Q,
       two's complement
   * - 0x040
     - STATUS
     - RO
     - 1..0 acquisition state (0 CMA, 1 LANE, 2 SYNC, 3 LOCKED), 2 locked,
       3 polarization swap, 5..4 skew in symbols
   * - 0x044
     - PILOT_STATUS
     - RO
     - 4..0 pilot lane of output X, 12..8 pilot lane of output Y, 17..16
       rotation of X, 19..18 rotation of Y, 20 polynomial of X, 21
       polynomial of Y
   * - 0x048
     - FREQ
     - RO
     - Current phase increment per symbol, 24 bits sign-extended to 32
   * - 0x04C
     - NOISE
     - RO
     - 15..0 noise estimate of X, 31..16 noise estimate of Y, as the
       demapper applies them
   * - 0x050
     - IRQ_STATUS
     - RW1C
     - Sticky events: 0 lock gained, 1 lock lost, 2 slip, 3 saturation,
       4 loss of signal
   * - 0x054
     - IRQ_MASK
     - RW
     - 4..0 enables of the IRQ_STATUS bits (0)
   * - 0x058
     - CNT_CTRL
     - WO
     - 0 snapshot, 1 clear. Reads as zero
   * - 0x080 + 4n
     - COUNT[n]
     - RO
     - Counter snapshots, n = 0..6, in the table of section Counters
   * - 0x100 + 4i
     - TAP_STAGE[i]
     - RW
     - i = 9f + k = 0..35: staged tap k of filter f, 11..0 I, 27..16 Q, two's
       complement. Reset: I = 1024 for i = 4 and i = 31 (the center taps of
       hxx and hyy), 0 for every other I and Q. A component written as
       -2048 is stored as -2047

The filters are numbered f = 0 (hxx), 1 (hxy), 2 (hyx) and 3 (hyy), and k is
the tap index 0..8 of the bus layout in the chapter "Receiver
microarchitecture", section "Buses". The meaning of each setting is given in
the chapter of the unit that uses it:

.. list-table::
   :header-rows: 1

   * - Fields
     - Signal
     - Used by
   * - LOS_THRESH, SAT_LIMIT
     - cfg_los_thresh, cfg_sat_limit
     - Input unit
   * - FREQ_INIT, FREQ_GAIN, SLOPE_GAIN, FD_THRESH
     - cfg_freq_init, cfg_freq_gain, cfg_slope_gain, cfg_fd_thresh
     - Frequency unit
   * - BPS_LIMIT
     - cfg_bps_limit
     - Phase search
   * - LANE_MARGIN, SLIP_CONFIRM
     - cfg_lane_margin, cfg_slip_confirm
     - Pilot unit
   * - LOSS_LIMIT, CMA_WORDS, SYNC_TIMEOUT, ACQ_TIMEOUT, HOLD_CMA, RESTART
     - cfg_loss_limit, cfg_cma_words, cfg_sync_timeout, cfg_acq_timeout,
       cfg_hold_cma, cfg_restart
     - Acquisition control
   * - MU_CMA, MU_DD, U_LOG2, CMA_RADIUS, FREEZE, TAP_LOAD, TAP_STAGE[i]
     - cfg_mu_cma, cfg_mu_dd, cfg_u_log2, cfg_cma_radius, cfg_freeze,
       cfg_tap_load, cfg_tap_values
     - Adaptation
   * - LLR_GAIN, PRIOR
     - cfg_llr_gain, cfg_prior
     - Demapper

TAP_STAGE[i] drives bits 24i+23..24i of ``cfg_tap_values``, I in the low 12
bits. The reset values make the receiver acquire on the reference channel
without any register write.

Commit rule
-----------

Every write lands in the pending copy. The committed copy drives the
``cfg_*`` outputs. It belongs to the datapath's reset domain: it holds the
reset values while the datapath is in reset (``dp_rst_n`` low), and it
takes the whole pending copy at these edges:

* every edge after the datapath reset until the input unit presents its
  first word, that is while no cycle with ``in_valid`` high has been seen.
  The edge that ends the cycle in which word 0 is on ``in_valid`` commits
  nothing,
* the edge that ends a cycle with ``in_valid`` high and ``in_tag`` equal to
  63 modulo 64 (CRX_COMMIT_WORDS). The new values hold from word 64m on.

A write counts for a commit edge only if its access cycle ends before that
edge, because the committed copy takes the pending copy as it was before the
edge. A write whose access phase is in the cycle of a commit edge therefore
reaches the committed copy at the next commit edge. For a word-level model,
let c0 be the cycle in which word 0 is on ``in_valid``. The first word that
uses a write with access cycle c (its commit word) is:

* word 0 if c <= c0 - 2,
* otherwise the first multiple of 64 greater than t + 1, where t is the tag
  of the last word on ``in_valid`` in cycle c or before it, counted from the
  datapath reset, and t = -1 if there is none. A write in cycle c0 - 1 thus
  applies from word 64.

RESTART and TAP_LOAD are commands. A write of 1 makes a command pending. At
a tag-63 edge the committed command takes the pending one and the pending one
clears, so ``cfg_restart`` or ``cfg_tap_load`` is 1 for exactly one commit
interval (the 64 words from 64m). A command written in the cycle of that edge
stays pending for the next interval. Commands are never committed by the
first rule: while the datapath is in reset or has not yet accepted its
first word, ``cfg_restart`` and ``cfg_tap_load`` are 0 and written commands
wait for the first tag-63 edge.

``cfg_tap_load`` is never 1 while ``cfg_freeze`` is 0. A TAP_LOAD write is
refused with pslverr unless ``cfg_freeze`` is 1 in its access cycle, so you
set FREEZE, wait until it is committed, write the staging registers and then
TAP_LOAD. A tag-63 edge at which the pending FREEZE is 0 discards a pending
TAP_LOAD: ``cfg_tap_load`` stays 0 and the command no longer reads as
pending. This happens when FREEZE is written to 0 after the TAP_LOAD and not
written back to 1 before that edge. The adaptation unit loads
``cfg_tap_values`` while ``cfg_tap_load`` is 1, as its own chapter states.
TAP_STAGE[i] is committed like every other setting, so you can write the
staging registers for the next load while a load is committed.

Status
------

STATUS, PILOT_STATUS, FREQ, NOISE and TAP_DATA show the datapath's signals
(``acq_state``, ``acq_locked``, ``pil_swap``, ``pil_skew``, ``pil_lane_x``,
``pil_lane_y``, ``pil_rot_x``, ``pil_rot_y``, ``pil_poly_x``, ``pil_poly_y``,
``nco_freq``, ``dem_noise_x``, ``dem_noise_y`` and ``adapt_taps``) as they
are in the access cycle, without a copy. They hold the datapath's reset
values while the datapath is in reset.

Interrupt
---------

Each IRQ_STATUS bit is set at the end of a cycle in which its event occurs.
A write of 1 clears a bit, and an event on the same bit in the access cycle
of that write leaves it set. ``irq`` follows one cycle after IRQ_STATUS and
IRQ_MASK, so an event shows on ``irq`` two cycles after it when its mask bit
is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set in a cycle with
   * - 0
     - LOCK_GAIN
     - ``acq_ev_lock_gain``
   * - 1
     - LOCK_LOSS
     - ``acq_ev_lock_loss``
   * - 2
     - SLIP
     - ``pil_ev_valid`` and ``pil_ev_slip``
   * - 3
     - SAT
     - ``in_valid`` and ``in_flags`` bit CRX_WFLAG_SAT (a word with more
       saturated samples than SAT_LIMIT)
   * - 4
     - LOS
     - ``in_valid`` and ``in_flags`` bit CRX_WFLAG_LOS

Counters
--------

Every counter is 32 bits, adds its increment at the end of each cycle and
stops at 0xFFFFFFFF. The increment of a cycle is registered first and added
one cycle later, so the count of a counter after the edge ending cycle t
covers the events of cycles up to t - 1 plus the registered increment of
cycle t.

.. list-table::
   :header-rows: 1

   * - n
     - Name
     - Increment in a cycle
   * - 0
     - WORDS_OUT
     - 1 with ``dem_ev_word`` (an output word)
   * - 1
     - ERASED_WORDS
     - 1 with ``dem_ev_erased`` (an output word with any erase flag set)
   * - 2
     - SLIPS
     - 1 with ``pil_ev_valid`` and ``pil_ev_slip`` (a confirmed slip)
   * - 3
     - DISAGREE
     - 1 with ``pil_ev_valid`` and ``pil_ev_disagree``
   * - 4
     - LOCK_LOSS
     - 1 with ``acq_ev_lock_loss``
   * - 5
     - SAT_SAMPLES
     - ``in_sat_count`` with ``in_valid`` (saturated samples of the word)
   * - 6
     - LOS_WORDS
     - 1 with ``in_valid`` and ``in_flags`` bit CRX_WFLAG_LOS

A write to CNT_CTRL with bit 0 set copies all seven counters into the COUNT
registers at the end of the access cycle, so one set of reads is consistent.
The copy holds every event up to the cycle before the access cycle. An event
in the access cycle is counted after the copy. With bit 1 set, every counter
restarts from the increment of the access cycle, so an event in that cycle is
kept. Setting both bits reads and restarts the counters without losing an
event. The COUNT registers hold their values until the next snapshot.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Setting, staging or command write and a commit edge
     - The write reaches the committed copy at the next commit edge; the
       commit takes the pending copy as it was before the write
   * - TAP_LOAD write and a commit edge that changes ``cfg_freeze``
     - The check uses ``cfg_freeze`` of the access cycle, before the edge
   * - Pending TAP_LOAD and a commit of FREEZE = 0
     - The load is discarded
   * - Counter increment and a snapshot
     - The snapshot excludes the event; the counter keeps it
   * - Counter increment and a clear
     - The counter holds that one increment
   * - Counter increment at 0xFFFFFFFF
     - The counter stays at 0xFFFFFFFF
   * - IRQ_STATUS clear and an event on the same bit
     - The bit stays set
   * - A command written while the same command is pending
     - One command, committed once
   * - Command written while the datapath is in reset or before word 0
     - It stays pending until the first tag-63 edge and acts from word 64
   * - TAP_DATA read and a change of ``adapt_taps``
     - The read returns the tap as it is in the access cycle
   * - Snapshot and clear in one CNT_CTRL write
     - The snapshot takes the counts up to the cycle before the access, and
       the counters restart from the access cycle's increments
   * - An event and ``presetn`` taking effect
     - The event is lost
   * - A tag-63 edge and ``presetn`` taking effect
     - The edge that ends the last cycle before the reset commits the
       pending copy as it was. Every later tag-63 edge commits the reset
       values and any write made after the reset
   * - A committed TAP_LOAD and ``presetn``
     - The load goes ahead in its commit interval with the staging values
       committed with it

Resets
------

``presetn`` and ``crx_rst_n`` pass through their own two-flop synchronizers,
as in the chapter "Receiver interface specification", section "Resets". A
pin sampled low at the edge ending cycle k puts its domain in reset from
cycle k + 2, and a pin sampled high at the edge ending cycle j lets the
domain run from cycle j + 2.

Register reset
^^^^^^^^^^^^^^

``presetn`` resets the host's side of the unit and leaves the committed copy
to the datapath. The settings in force therefore change only at a commit
edge, so every unit changes to the reset values at one word, and valid gaps
never change an output value. The datapath keeps running throughout.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Outcome of ``presetn`` alone
   * - Pending settings and TAP_STAGE[i]
     - Reset values from cycle k + 2. Writes are taken again from cycle
       j + 2
   * - Pending RESTART and TAP_LOAD
     - Dropped. CMD reads 0
   * - Committed settings and staged taps (``cfg_*``, ``cfg_tap_values``)
     - Kept. They change only at a tag-63 edge, and the first tag-63 edge
       that ends cycle k + 2 or a later cycle commits the reset values
       together with any write made after the reset
   * - Committed commands (``cfg_restart``, ``cfg_tap_load``)
     - Kept to the end of their commit interval, so a committed load uses
       the staging values committed with it. The next tag-63 edge commits
       the pending commands, which the reset cleared
   * - Commit state (the words counted since the datapath reset)
     - Kept, because it belongs to the datapath
   * - Counters and COUNT[n]
     - Zero. Events of cycles up to j + 1 are lost, and counting restarts
       with the events of cycle j + 2
   * - IRQ_STATUS, IRQ_MASK and ``irq``
     - Zero, ``irq`` low. Events of cycles up to j + 1 are lost, and an
       event in cycle j + 2 sets its bit
   * - TAP_INDEX
     - 0, so TAP_DATA shows applied tap 0
   * - APB
     - ``pready`` low from cycle k + 2 to cycle j + 1, so an access phase
       in those cycles waits and has no effect. An access phase in cycle
       j + 2 completes in that cycle

The pending copy takes its reset values at the start of cycle k + 2, so it
counts for a commit edge exactly as a write whose access cycle is k + 1,
and its commit word follows from the rule in section "Commit rule". For
example, take LLR_GAIN 32 committed for words 64n onwards. If the input
unit presents word 64n + 63 after cycle k + 1, words 64n to 64n + 63 use
32 and the reset value 16 applies from word 64n + 64, whatever the valid
gaps. If it presents that word in cycle k + 1 or before, 16 applies from
word 64n + 128.

Note that an access in the first cycles after the reset sees the pending
copy. A read of a RW register returns its reset value while the committed
copy can still hold the old setting until the next commit edge. A TAP_LOAD
write is checked against ``cfg_freeze``, which can still be 1 then, and is
discarded at that edge unless FREEZE is written to 1 before it.

Datapath reset
^^^^^^^^^^^^^^

``crx_rst_n`` alone leaves every register, the pending copy, the counters,
their snapshots and the interrupt state as they are. While the datapath is
in reset, the committed copy holds the reset values and the committed
commands are 0. From the first cycle after the reset until its first word,
the committed copy follows the pending copy at every edge, so pending
writes and writes made meanwhile apply from word 0. Pending commands stay
pending until the first tag-63 edge after the reset. An increment registered
before the reset is still added. The datapath raises no events while it is
in reset.

Verification
------------

The unit testbench (``dv/crx/units/regs``) drives the APB port and every
datapath input at random and compares the unit in every cycle with a
cycle-by-cycle model written from this chapter: every response and read
value, every ``cfg_*`` output and ``irq``. Besides random transfers with
words, events and status changing underneath, it runs these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - What is checked
   * - Reset values
     - Every mapped register after reset, and again after a register reset
       at the end
   * - Map
     - Every one of the 1,024 word addresses: pslverr and zero read data on
       unmapped ones, pslverr on writes to read-only ones, all-ones and
       random writes to every RW register, byte address bits ignored
   * - Stored-as rules
     - SLIP_CONFIRM and LOSS_LIMIT of 0, SLOPE_GAIN of 0, 1 and 2, U_LOG2
       of 7, FREQ_INIT beyond both limits, a tap component of -2048,
       TAP_INDEX of 36 and 63
   * - Commit timing
     - Writes at random times against random word gaps; writes in the
       cycle before word 0 and in the cycle of word 0 after a datapath reset
   * - Tap load
     - TAP_LOAD refused outside FREEZE, loads inside it, a load discarded by
       FREEZE = 0, readback of all 36 applied taps
   * - Interrupt
     - Each bit with its mask, an event in the access cycle of its clear
   * - Counters
     - Snapshots and clears with events in the access cycle, every counter
       saturated from a value the testbench deposits near the top
   * - Resets
     - presetn in traffic, crx_rst_n in traffic with pending writes and a
       pending command, and an access in the first cycle after each.
       presetn with non-reset settings committed, at random cycles against
       random word gaps, in the cycles around a tag-63 edge, and during a
       committed tap load with new staging values, each compared with the
       committed copy in every cycle up to and after the next commit edge

A pass needs at least 3,000 reads, 2,000 accepted writes, 400 error
responses, 150 word commits and 5 tap loads. The bound checker
``imt_crx_regs_checker`` carries the APB protocol, the pready and pslverr
rules, the commit timing, counter saturation, ``irq`` and the one-hot
register and tap selects as assertions.
