Receiver interface specification
================================

imt_crx_top is the coherent receiver of one digital subcarrier: a
dual-polarization 16QAM signal of 8.4 GBd, sampled at two samples per symbol.
It equalizes and separates the two polarizations with an adaptive 2x2 filter,
removes the carrier frequency offset and the phase noise, resolves the phase
and polarization ambiguities with pilot symbols, and demaps every data
symbol to eight 5-bit LLRs. Its output port is the FEC's receive input,
wired straight across (``crx_out_*`` to ``rx_in_*`` of imt_top). Everything
runs on one clock of 400 MHz, the FEC's.

A cycle is one period of ``clk``. "Accepted in cycle t" means sampled at the
rising edge that ends cycle t. Numbers in capitals are constants of
``rtl/include/imt_crx_params.vh`` and ``rtl/include/imt_crx_regmap.vh``. The
bit-exact rules of each unit are given in its own chapter ("Input unit and
equalizer", "Frequency unit", "Phase search", "Pilot unit", "Acquisition
control", "Equalizer adaptation", "Demapper", "Receiver registers"), and
the timing contract between the units in "Receiver microarchitecture".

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
     - The only clock, 400 MHz
   * - presetn
     - in
     - 1
     - Register, counter and interrupt reset, active low
   * - crx_rst_n
     - in
     - 1
     - Datapath reset, active low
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
     - High in every access phase while the register domain is out of reset
   * - pslverr
     - out
     - 1
     - Error response (chapter "Receiver registers", section "Access timing")
   * - irq
     - out
     - 1
     - Level interrupt, set while any IRQ_STATUS bit is set together with its
       IRQ_MASK bit
   * - crx_in_valid
     - in
     - 1
     - A sample word is offered; no backpressure, gaps allowed
   * - crx_in_x, crx_in_y
     - in
     - 672
     - 42 complex samples of polarization X and Y
   * - crx_out_valid
     - out
     - 1
     - An LLR word; the FEC's ``rx_in_valid``
   * - crx_out_llr
     - out
     - 800
     - 160 LLRs of 5 bits; the FEC's ``rx_in_llr``
   * - crx_out_erase
     - out
     - 8
     - One erase flag per 20 lanes; the FEC's ``rx_in_erase``
   * - crx_lock
     - out
     - 1
     - The word on crx_out was released in the acquisition state LOCKED

Signal format
-------------

Each polarization carries 21 symbols per word, in time order. Every 21st
symbol of each polarization is a pilot, at the same symbol time in both
polarizations, and the other 20 carry data. The lane of the pilot in the
input word (0..20) is not known to the receiver, which finds it.

.. list-table::
   :header-rows: 1

   * - Item
     - Format
   * - Input sample
     - Sample k (0..41, k = 0 first in time) of a polarization sits at bits
       16k+15..16k: I in bits 16k+7..16k and Q in bits 16k+15..16k+8, 8-bit
       two's complement. Samples 2j and 2j+1 belong to symbol time j
   * - Input level
     - 16QAM levels of 16 and 48 codes per dimension before noise (44.7
       codes rms per polarization). A component of -128 is clipped to -127
   * - Data symbol
     - Gray 16QAM per polarization, levels -3, -1, +1, +3 per dimension. Per
       dimension a sign bit (0 for positive) and an amplitude bit (0 for the
       inner level)
   * - Data bits
     - Independent and uniform, as a scrambler upstream gives them.
       Acquisition and the targets hold for such data only, and nearly
       constant data may never pass the lane search
   * - Pilot symbol
     - (+-3, +-3). Pilot k carries bits b[2k] on I and b[2k+1] on Q of its
       polarization's sequence, 0 giving +3. X uses b[n] = b[n-6] xor b[n-7]
       (x^7 + x^6 + 1) and Y b[n] = b[n-3] xor b[n-7] (x^7 + x^3 + 1), each
       free running
   * - Output word
     - The 20 data symbols of one input word in time order, pilot removed.
       Data symbol s fills lanes 8s..8s+7: X-I sign, X-I amplitude, X-Q
       sign, X-Q amplitude, then the same for Y. Lane i sits at bits
       5i+4..5i and is bit 160m + i of the FEC's stream
   * - LLR
     - 5-bit two's complement, -15..15, with the sign convention of the FEC's
       receive input. Erase flag g covers lanes 20g..20g+19

Es/N0 is the energy of a data symbol over N0, per polarization. Pilots are
left out of Es and of every bit error rate.

Latency and throughput
----------------------

Every accepted input word yields exactly one output word, in order. Output
word w is the data of input word w. It is presented on ``crx_out_*``
exactly CRX_OUT_LAT (31) cycles after the cycle in which input word w+5 was
accepted, whatever the valid gaps before it. With gap-free input that is 36
cycles after word w itself, within the 64 that the receiver's targets allow. The first five words after a datapath
reset produce no output until the five words after them arrive, and words
still in the pipeline when the input stops stay there until more words
arrive. Outside output words ``crx_out_valid`` is low.

The output values depend only on the sequence of accepted input words and on
the words at which register writes commit, never on the valid gaps.

Acquisition and lock
--------------------

After the datapath reset the receiver adapts its equalizer blindly (CMA),
then finds the pilot lane of each equalizer output (LANE), aligns the two
outputs to one lane, locks PRBS checkers on the pilots (SYNC) and then runs
decision directed (LOCKED). The chapter "Acquisition control" gives the
states, their word counts and timeouts.

Every word is released by the pilot unit in one acquisition state, the state
after the events of the word before it, and a word released in any state
other than LOCKED is erased whole: all eight flags are set and every LLR is
0. ``crx_lock`` travels with the output words. With every output word it
shows whether that word was released in LOCKED, so every word that leaves
while ``crx_lock`` is low is erased whole. The events of a word can change
the state, and ``crx_lock`` then changes in the cycle after that word
leaves. The word whose events drop lock therefore leaves with ``crx_lock``
high and erased only by the rules of a LOCKED word, and the sync word that
gains lock leaves erased whole with ``crx_lock`` low. Between output words
``crx_lock`` holds, except for that one change. The STATUS register and the
LOCK_GAIN and LOCK_LOSS interrupt events follow the state itself, which
changes seven cycles before ``crx_lock``.

Erasures
--------

An erased data symbol has its eight LLRs set to 0, and every erase flag
whose 20 lanes hold an erased LLR is set. Whole words are erased when they
are released in a state other than LOCKED, when the word carries loss of
signal or more saturated samples than SAT_LIMIT, or when the phase search
flags its metric as an outlier. In words released in LOCKED, the pilot
unit decides regions of 20 data symbols between consecutive pilots and
erases a region unless the pilots on both its sides agree with the tracked
quadrant (chapter "Pilot unit", section "Regions and erasures"). A confirmed slip erases one region, at
most 180 lanes (9 flags over two output words), and an unconfirmed pilot
disagreement erases the two regions around its pilot.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Sample component -128
     - Clipped to -127 and counted as saturated
   * - More saturated samples in a word than SAT_LIMIT
     - The word is erased whole, counted in SAT_SAMPLES, IRQ bit SAT
   * - Word power below LOS_THRESH (loss of signal)
     - The word is erased whole and counted in LOS_WORDS, IRQ bit LOS; the
       frequency loop holds; a locked receiver drops lock at that word and
       restarts in CMA with its current taps
   * - Sample slip upstream (a sample dropped or repeated)
     - The pilot lane moves, the pilots disagree, LOSS_LIMIT events drop
       lock, and the receiver acquires again. Until lock drops, regions that
       the pilot rules leave unerased can carry wrong data, and the words of
       the first few hundred after the new lock can carry errors while the
       equalizer settles. Neither error count is bounded
   * - Pilot lane not found (margin not met, or lanes more than two symbols
       apart)
     - The search repeats while the state is LANE
   * - No PRBS lock within SYNC_TIMEOUT words
     - Back to LANE
   * - No lock within ACQ_TIMEOUT words
     - Every tap initialized, FREQ_INIT reloaded, back to CMA
   * - Both outputs locked to one polynomial (singularity)
     - The Y taps are initialized from the X taps, back to CMA
   * - X locked to the Y polynomial and Y to the X polynomial
     - The two outputs are swapped (STATUS bit swap)
   * - Unconfirmed pilot disagreement while locked
     - The two regions around the pilot are erased, counted in DISAGREE,
       one event toward LOSS_LIMIT
   * - Confirmed slip (SLIP_CONFIRM pilots with the same nonzero quadrant
       error)
     - The quadrant is corrected from the first of those pilots, the region
       before it is erased, counted in SLIPS, IRQ bit SLIP, one event toward
       LOSS_LIMIT
   * - LOSS_LIMIT events within 64 locked words
     - Lock lost (LOCK_LOSS, IRQ bit), back to CMA with the current taps
   * - Phase search metric above BPS_LIMIT times its running mean
     - The word is erased whole
   * - TAP_LOAD while the committed FREEZE is 0
     - pslverr, nothing changes
   * - APB access to an unmapped address or a write to a read-only one
     - pslverr, read data zero, no effect
   * - Register write during any of these
     - The write commits at its commit word by the rule below, independent
       of the event; the event follows its own rule with the settings in
       force for its word

Settings and commit
-------------------

Settings are written into a pending copy and committed at word boundaries.
The committed copy takes the pending copy at the clock edge that ends the
cycle in which the input unit presents a word whose index is 63 modulo
CRX_COMMIT_WORDS (64). The input unit presents word w three cycles after the
port accepted it, so a write completed up to two cycles after the port
accepted word 64m-1 still commits at word 64m. Every unit then processes
that word and the following ones with the new settings. A write made while
the datapath is in reset, or after it and before its first word, applies
from word 0, except one in the last cycle before the input unit presents
word 0, which commits at word 64.
The exact rule, with
the commit word of every write, the commands RESTART and TAP_LOAD,
the register map, the counters with their snapshot and the interrupt are in
the chapter "Receiver registers".

Resets
------

Each reset pin passes through a two-flop synchronizer, as in the FEC. A pin
sampled low at the edge ending cycle k puts its domain in reset from cycle
k + 2, and a pin sampled high at the edge ending cycle j lets the domain run
from cycle j + 2, the first cycle in which a port of that domain accepts a
transfer. The clock must run during a reset.

presetn
    Resets the registers, the pending settings and commands, the counters,
    their snapshots and the interrupt state. The committed settings belong
    to the datapath, which keeps running. They change only at a commit
    edge, where the reset values are committed like a write, so every unit
    takes them at the same word and valid gaps never change an output
    value.
crx_rst_n
    Resets every datapath unit and the committed settings. Words in flight
    are dropped without output, ``crx_out_valid`` and ``crx_lock`` are low,
    and input words are ignored. The word index restarts at 0, the taps are
    initialized, the frequency takes FREQ_INIT and acquisition starts in
    CMA. The registers, pending settings, counters and interrupt state keep
    their values, and settings written meanwhile apply from word 0.

The table gives what each reset alone does at the ports, with pin low
sampled at the edge ending cycle k and pin high at the edge ending cycle
j. The chapter "Receiver registers", section "Resets", gives every register
item and the commit word of the reset values.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Port or state
     - presetn alone
     - crx_rst_n alone
   * - APB
     - ``pready`` low from cycle k + 2 to j + 1, so an access phase waits
       and has no effect. An access phase in cycle j + 2 completes in that
       cycle and sees the reset values
     - Unaffected
   * - ``irq``
     - Low from cycle k + 2. Events up to cycle j + 1 are lost
     - Unaffected. The datapath raises no events while in reset
   * - Sample input
     - Unaffected
     - Ignored from cycle k + 2 to j + 1. A word in cycle j + 2 is
       accepted as word 0
   * - LLR output and ``crx_lock``
     - Words keep flowing. From the first commit word after the reset they
       use the reset settings
     - Low from cycle k + 2. Words in flight are dropped
   * - Settings in force
     - Kept until the next commit edge, then the reset values and any
       write made after the reset
     - Pending settings apply from word 0
   * - Counters, snapshots, IRQ_STATUS, IRQ_MASK
     - Zero
     - Kept

Concurrent events
-----------------

.. list-table::
   :header-rows: 1

   * - Events in one word or cycle
     - Outcome
   * - Register write, forced slip and lock loss in one word
     - Independent: the write commits at its commit word, the slip and the
       loss follow the pilot and acquisition rules for that word
   * - IRQ_STATUS clear and an event on the same bit
     - The bit stays set
   * - Counter clear and an event
     - The counter holds the one event
   * - Tap load and adaptation update
     - Cannot meet, because a load is accepted only while the taps are
       frozen
