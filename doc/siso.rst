SISO lane pipeline
==================

The SISO decoder (``imt_siso``) holds eight identical lanes and a short
control pipeline that carries the line tag (context, orientation, group and
pass) beside them. Each lane decodes one 128-bit line per cycle in exactly 16
register stages, counting its input register. A line captured at the clock
edge that ends cycle t leaves the stage 16 registers during cycle t + 16. The
values it computes are defined in the Decoding algorithm chapter, sections
"SISO lane" and "Working values".

Lane structure
--------------

The lane works on the whole line only where it must. The search for the four
least reliable positions, the syndrome and the per-position delay lines see
all 128 positions. Everything between the test patterns and the clipped
extrinsic value works on 20 slots instead: slots 0 to 3 hold the least
reliable positions p_0..p_3 and slot 4 + t holds the correction position of
test pattern t. Only these positions can have a competitor, so every other
position takes the beta term, which is computed once per line and added to C
at each position. Slots that name a position already held by a lower slot,
and slots of patterns without a correction, are marked as duplicates and are
never written back.

A position without a competitor whose reliability is zero takes a zero term
instead of beta, so its next R is C. A slot applies this rule to W with the
reliability gathered at the slot. For the other positions, a flag per
position (reliability zero) is formed from the reliability line at stage 6
and is delayed beside the decoder to stage 13, where it selects the zero
term in place of the beta term.

The least reliable search is a tree of seven merge levels. Each merge takes
two sorted lists of up to four (reliability, position) entries, where the
left list always holds the lower positions, so the left entry wins a tie in
reliability. The merge compares every pair across the two lists and places
each entry with a one-hot select.

The decision and the competitors use one 16 x 16 order matrix, where pattern
u is ahead of pattern t when u is valid and M_u < M_t, or M_u = M_t and
u < t. The decision is the valid pattern that no other pattern is ahead of.
The competitor of a slot is the pattern, among the valid patterns that differ
from the decision at that slot, that none of the others is ahead of.

Stages
------

Data registers load only when the previous stage holds a valid line, so an
idle lane does not toggle. Only the valid pipelines are reset.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Registered result
   * - 1
     - Hard decisions y and reliabilities (C in pass 1, R otherwise), C, pass
       parameters
   * - 2
     - Syndrome and parity of y, merge levels 1 and 2 (32 sorted lists of 4)
   * - 3
     - Merge levels 3 and 4 (8 lists)
   * - 4
     - Merge levels 5 and 6 (2 lists)
   * - 5
     - Merge level 7 (p_0..p_3), their syndrome columns, the syndrome, parity
       and flipped-reliability sum of all 16 patterns
   * - 6
     - Correction position of each pattern (syndrome-to-position table),
       pattern validity
   * - 7
     - y, reliability, and C gathered at the 20 slots, zero-reliability flag
       of every position
   * - 8
     - Corrections matched against the flipped positions and each other,
       slot membership of every candidate, duplicate slots
   * - 9
     - Metrics M_t
   * - 10
     - Order matrix and one-hot decision select
   * - 11
     - Decision metric, decision membership per slot, competitor metric per
       slot
   * - 12
     - W per slot (beta, or zero where the slot reliability is zero, for a
       slot without a competitor), decision per position, beta term
       min(clip, (beta x alpha + 8) >> 4)
   * - 13
     - alpha x abs(W) rounded half away from zero, per slot
   * - 14
     - Clipped X and C + X per slot, C plus the beta term per position, or C
       alone where the zero-reliability flag is set
   * - 15
     - Slot results placed back at their positions, other positions from the
       beta term
   * - 16
     - Output registers: next R, decision, h

Widths
------

.. list-table::
   :header-rows: 1

   * - Value
     - Range
     - Bits
   * - Reliability rel_j
     - 0..31
     - 5
   * - Metric M_t
     - 0..155
     - 8
   * - abs(W)
     - 0..186
     - 8 and a sign
   * - abs(A)
     - 0..360
     - 9 and a sign
   * - abs(X)
     - 0..clip
     - 5 and a sign
   * - abs(Z) before saturation
     - 0..46
     - 6
   * - Next R magnitude
     - 0..31
     - 5

Registers hold only the bits that can change. A list of the least reliable
search that comes from a run of 4, 16 or 64 positions keeps the offset of
each position inside its run (2, 4 or 6 bits), and the run index is put back
from the wiring before the next merge. The flipped-reliability sum of a
pattern of weight w is kept at the width of 31w (5 bits for one flip, 6 for
two, 7 for three and four), and pattern 0 keeps no sum. The metric of
pattern 0 is at most one reliability, so it is registered in 5 bits. The
order matrix is registered without its diagonal, and the write-back flag is
registered for the 16 correction slots only, since slots 0 to 3 always hold
their position first. The pattern, least reliable and slot counts (4, 16 and
20) are the ``IMT_SISO_*`` constants of ``imt_params.vh``.

The two constant tables, the syndrome column of each position and the
position of each syndrome, are generated into ``imt_code_tables.vh`` by
``scripts/gen_code_tables.py``. Entry 127 of the column table is zero, and
entry 0 of the position table names position 127, so a pattern with odd
parity and a zero syndrome corrects the parity position without a special
case.

Assertions
----------

Bound checkers assert that every merge select and the decision select are
one-hot, that each competitor select and each write-back select is one-hot or
zero, that at least eight patterns decode on every line, that metrics, W and
the scaled value stay in the ranges above, that no clipped value exceeds the
clip bound, and that every accepted line leaves after exactly 16 cycles with
its own tag.

Synthesis
---------

One lane was synthesized alone at the ASAP7 slow corner (RVT, SS) with the
project constraints: a 2500 ps clock with 50 ps of setup uncertainty, and 30%
of the period on every input and output. You can repeat the run with the unit
synthesis script described in ``tools/``, naming ``imt_siso_lane`` and
``rtl/imt_siso_lane.f``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um^2)
     - Worst setup slack (ps)
     - Slack with layout estimate (ps)
   * - imt_siso_lane
     - 136,562
     - 24,815
     - 18,737
     - +529
     - +402

The first slack is from ideal clocks and wires estimated by fan-out. The
second adds the estimate of synthesis for wires, clock tree and port buffers.
Synthesis reports no constant register in the lane. It still merges 40
register bits with a twin that holds the same or the inverted value: the
overall parity and correction flag of each pattern, which differ from those
of pattern 0 only by the pattern weight, the top metric bit of each
single-flip pattern, and the slot flag of pattern 0 at its own correction.
The worst paths run from the alpha register through the slot multipliers of
stage 13. The competitor metrics of stage 11 and the pattern syndromes of
stage 5 come next. The per-position delay lines (y, reliability, C and the
zero-reliability flag beside the decoder) hold most of the flops. The
eight-lane decoder was not synthesized with the final RTL.
