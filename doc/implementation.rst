Implementation
==============

The design is synthesized whole at one clock of 400 MHz (2,500 ps) against
the ASAP7 RVT slow-corner libraries (SS). Layout runs unit by unit, because the
full design is far past what one layout run takes. The commands, their
versions and the scripts behind ``make synth`` are described in
``tools/README.rst``.

Synthesis setup
---------------

You run ``make synth`` to synthesize ``imt_top`` from ``rtl/imt_top.f``. The
behavioural model of the SRAM macro (``rtl/macros/fakeram7_64x256.v``) is left
out, so every ``fakeram7_64x256`` instance stays a black box timed by the
platform's Liberty model. The results go to ``build/synth/imt_top/`` and
contain the netlist, the worst paths, the failing endpoints, the cell usage
and a ``summary.txt`` with the figures of the table below. The run fails when
synthesis fails, when a constraint does not apply or when a figure is missing
from its report.

A unit is synthesized alone with the same script, constraints and libraries,
by naming the unit and its file list::

    tools/synth_top.sh imt_siso_lane rtl/imt_siso_lane.f

The settings that differ from the defaults are the following:

* The cells that the platform excludes from layout (``*x1p*``, ``*xp*``,
  ``SDF*`` and ``ICG*``) are excluded from synthesis too.
* Registers keep their polarity, so that the netlist can be proved equal to the
  RTL.
* Memories of up to 8,192 bits are built from registers. The working-block
  banks are register arrays by design (16 entries of up to 384 bits). Every
  array past 4,096 bits that belongs in SRAM is mapped to macros by the RAM
  wrapper before synthesis sees it.
* Constants are driven by ``TIEHIx1`` and ``TIELOx1`` cells.

Two slacks are reported. The worst slack and the TNS are timed with ideal
clocks and wires estimated from fan-out, before any repair. The estimate
column adds a layout estimate of wires, clock tree and port buffers. Neither
replaces the timing after routing.

Constraints
-----------

``syn/imt_top.sdc`` is the only constraint file. It fits ``imt_top`` and
every unit alone, because it finds the clock and the data ports by name.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,500 ps, setup uncertainty 50 ps, hold uncertainty 20 ps
   * - Input delay, every port but ``clk``
     - 1,750 ps maximum (70% of the period) unless a connection budget
       applies, 50 ps minimum
   * - Output delay, every output
     - 1,750 ps maximum unless a connection budget applies, -50 ps minimum
   * - Maximum delay of ``psel``, ``penable``, ``pwrite``, ``paddr``,
       ``pwdata``, ``pready``, ``pslverr`` and ``prdata``
     - 875 ps (35% of the period)
   * - Port reference
     - The clock pin of the first register of the unit, by name
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2 fF

A path between two units runs through the driver's output, the wire and the
receiver's input. A unit alone sees the rest of that path as the external
delay of its port, so it keeps the period less that delay and the setup
uncertainty. The assembled path pays the uncertainty once, so a connection
fits in one period when

.. code-block:: text

    output delay of the driver + input delay of the receiver >= 2,450 ps + wire

By default every port gets 70% of the period (1,750 ps), so each side keeps
700 ps and the wire 1,050 ps. An output must hold its old value until 70 ps
after the reference edge (the 50 ps of the minimum delay plus the hold
uncertainty), while an input assumes 50 ps, so the minimum delays compose
with 20 ps to spare for skew between the reference registers of the two
units.

The APB master launches ``psel``, ``penable``, ``pwrite``, ``paddr`` and
``pwdata`` and samples ``pready``, ``pslverr`` and ``prdata`` in the same
cycle, and the registers answer through logic alone. At 70% on both ends that
response would keep -1,050 ps, so these ports take 35% each, and the response
keeps the same 700 ps as any other unit side. ``paddr`` and ``pwdata`` joined
the group after the layout calls of 90db8ef to 9770a9e, because the
receiver's registers answer ``pslverr`` from ``pwdata``. Of the laid-out
units only the registers have these ports, and they were laid out again.

The port delays count from the clock at a register clock pin of the unit
(``-reference_pin``), not from the ``clk`` port. In the full design every
data port of a unit is driven or captured by a register of a neighbouring
unit on the same clock tree, so its data launches one insertion delay after
the clock edge at the port. Counted from the ``clk`` port, an input would
launch a whole tree early, and in the input buffer hold repair then padded
every input path by the insertion delay and stopped at its buffer limit.
Before the clock tree is built the reference pin is ideal, like the port, so
synthesis sees the same constraints as before. After the tree is built, the
timer launches a port path at the late clock arrival at the reference pin
and captures it at the early arrival at the endpoint, and it removes no
common-path pessimism between the two. Every port path of a unit run
therefore also pays the early-to-late spread of the shared part of the tree
(about 12 ps at WC in the iteration controller), and any skew between the
reference register and the endpoint.

Connection budgets
~~~~~~~~~~~~~~~~~~

The default cannot time two kinds of connection. Where the driver is a
register with no logic after it, that side needs only clock-to-Q and a
buffer, while some receivers need more than 700 ps. A path from an input of a
unit straight to one of its outputs is charged 70% at both ends and keeps
-1,050 ps whatever its own delay. These connections take the maximum delays
of the table ``connection_budgets`` in ``syn/imt_top.sdc``, one row for each
group of ports with the unit, the share of the period and the reason. A row
applies only where its unit is the design, so the ports of ``imt_top``, some
of which share their names with ports of ``imt_tx``, keep the default. The
minimum delays do not change and still compose as above.

The output of a bare register takes 80% (2,000 ps), which leaves it 450 ps,
and its receiver takes 34% (850 ps), which leaves the receiver 1,600 ps. The
wire keeps 2,000 + 850 - 2,450 = 400 ps. A receiver of the same net that keeps
the default leaves the wire 1,300 ps.

.. list-table:: Connections from bare registers
   :header-rows: 1

   * - Net
     - Driving register
     - Output delay (ps)
     - Receiver
     - Input delay (ps)
     - Wire (ps)
   * - ``cfg_align``
     - ``align_q`` of ``imt_regs``
     - 2,000
     - ``imt_rx_framer``
     - 850
     - 400
   * - ``frm_*``
     - The delay line ``dl_*`` of the framer
     - 2,000
     - ``imt_llr_cond``, and ``imt_iter_ctl`` for ``frm_sob``
     - 850
     - 400
   * - ``cnd_eob``, ``cnd_blk_*``
     - Output registers of ``imt_llr_cond``
     - 2,000
     - ``imt_iter_ctl``
     - 850
     - 400
   * - ``siso_out_valid``, ``_ctx``, ``_col``, ``_group``, ``_pass``
     - ``siso_valid`` and ``siso_tag_pipe`` of ``imt_siso``
     - 2,000
     - ``imt_iter_ctl``
     - 850
     - 400
   * - ``siso_out_dec``
     - ``lane_out_dec`` of every ``imt_siso_lane``
     - 2,000
     - ``imt_iter_ctl``
     - 850
     - 400
   * - ``rx_lock``
     - ``rx_lock`` of the framer's quality module
     - 2,000
     - ``st_rx_lock`` of ``imt_regs``
     - 1,200
     - 750
   * - ``st_tx_in_step``
     - ``tx_step_q`` of ``imt_tx`` through one compare
     - 2,000
     - ``imt_regs``
     - 1,200
     - 750

``cfg_align`` also reaches ``imt_iter_ctl`` and ``imt_tx``, which keep the
default 1,750 ps, and ``rx_lock`` also leaves ``imt_top`` at 70%, which leaves
the wire 250 ps. The tag pipeline sits in ``imt_siso`` outside the lanes, so
no unit run checks its side of the budget.

A path through a unit takes the part of its chain that the units on either
side leave. Every chain below starts at a register or at an input of
``imt_top`` and ends at a register or an output of ``imt_top``, and its shares
add up to exactly 2,450 ps.

.. list-table:: Chains through a unit
   :header-rows: 1

   * - Chain
     - Before the unit (ps)
     - Through the unit (ps)
     - After the unit (ps)
   * - Reset and status to the APB read (``imt_regs``, ``rst_n``,
       ``st_rx_lock`` and ``st_tx_in_step`` to ``prdata``, ``pready`` and
       ``pslverr``)
     - 1,200: the reset synchronizer of ``imt_top``, ``rx_lock`` of the
       framer or ``tx_step_q`` of the transmitter, and the wire
     - 375
     - 875: the APB master
   * - Transmit ready (``imt_tx``, ``rst_n`` to ``tx_in_ready`` and
       ``tx_in_eob``)
     - 400: the transmit reset synchronizer of ``imt_top`` and the wire
     - 300
     - 1,750: the outputs of ``imt_top``
   * - Transmit events (``imt_tx``, ``tx_in_valid`` and ``tx_in_sob`` to
       ``ev_tx_*``)
     - 1,750: the inputs of ``imt_top``
     - 300
     - 400: 150 of wire and 250 in ``imt_regs``, which takes ``ev_tx_*`` at
       88% and captures them in ``inc_q`` and ``irq_status_q`` behind one gate
   * - Working-block read (``imt_blk_bank``, ``bank_rd_entry`` to
       ``bank_rd_c`` and ``bank_rd_r``)
     - 1,000: ``wb_rd_*`` of the iteration controller, the entry logic of
       ``imt_blk_work`` and the wire
     - 550
     - 900: the context select, the rotator, the wire and the input stage of
       a SISO lane
   * - Readout (``imt_blk_bank``, ``bank_ro_entry`` and ``bank_ro_pair`` to
       ``bank_ro_dec`` and ``bank_ro_h``)
     - 1,000: the read request of ``imt_out``, the glue and the wire
     - 550
     - 900: the glue, the wire and ``imt_out``

The bank's 550 ps covers the 472 ps of its read multiplexer and the port
buffers. In the working-block read the iteration controller and the SISO lane
each keep the 700 ps of the default in their own runs, which leaves 300 ps for
the entry logic and wire and 200 ps for the context select, the rotator and
the wire. That glue lies outside every unit run. The full design's synthesis
(``make synth``) times the chain whole, and in the layout estimate of run 11
the path from the slot counter of the iteration controller through a bank
into a SISO lane (``u_siso.g_lane[3].u_lane.lane_rel_s1``) keeps +43.7 ps.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - ``set_false_path -from`` the ports ``presetn``, ``rx_rst_n`` and
       ``tx_rst_n``
     - The three reset pins are asynchronous to ``clk``. Each pin reaches only
       the first flop of its own two-flop synchronizer, which resolves
       metastability. The synchronized resets leave the synchronizers as
       register outputs and are timed as ordinary paths, including recovery at
       every asynchronous reset pin.

There is no other exception. In a unit run the reset input ``rst_n`` is a
synchronized reset and is timed like any other input.

Results
-------

The full design was synthesized thirteen times with ``make synth``, the
first two on 8 threads, the next seven on 4, 4, 6, 4, 4, 4 and 4 threads and
runs 10 to 13 on 3, and
every unit alone with ``tools/synth_top.sh UNIT LIST`` on 3 or 4 threads. The
machine was running other jobs during these runs, at a load of 30 to 60 on 8
cores for runs 1 to 7 and of 4 to 16 for runs 8 and 9, so the runtimes are
upper bounds. A negative slack is a failing path, and such paths are fixed in
the RTL, never by relaxing the clock.

.. list-table:: Full design (``make synth``)
   :header-rows: 1

   * - Figure
     - Run 1
     - Run 2
     - Run 3
     - Run 4
     - Run 5
     - Run 6
     - Run 7
     - Run 8
     - Run 9 (release)
     - Run 10
     - Run 11
     - Run 12
     - Run 13
   * - Worst slack (ps)
     - -225.3
     - -103.2
     - +23.3
     - -71.5
     - +183.7
     - +54.0
     - +154.1
     - +267.2
     - +53.6
     - +161.8
     - -23.5
     - +157.9
     - +229.9
   * - TNS (ps)
     - -8,728.8 over 91 endpoints
     - -2,145.8 over 43 endpoints
     - 0
     - -354.9 over 7 endpoints
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - -317.2 over 44 endpoints
     - 0
     - 0
   * - Layout estimate (ps)
     - -91
     - +5
     - +22
     - +29
     - +10
     - 0
     - +2
     - +17
     - +13
     - -60
     - +41
     - +20
     - -127
   * - Cells
     - 2,806,247
     - 2,808,848
     - 2,816,910
     - 2,820,220
     - 2,813,123
     - 2,824,506
     - 2,842,840
     - 2,843,513
     - 2,843,031
     - 2,848,159
     - 2,847,814
     - 2,851,428
     - 2,851,956
   * - Flops
     - 644,198
     - 644,589
     - 645,967
     - 645,952
     - 646,468
     - 646,465
     - 654,536
     - 654,408
     - 654,408
     - 654,408
     - 654,418
     - 654,418
     - 654,418
   * - Macros
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
     - 12
   * - Area (um²)
     - 425,852.6
     - 426,231.8
     - 427,183.2
     - 427,564.6
     - 427,078.3
     - 428,118.1
     - 431,736.6
     - 431,385.0
     - 431,261.9
     - 431,939.3
     - 432,216.6
     - 431,988.6
     - 432,218.0
   * - Runtime (s)
     - 880
     - 588
     - 756
     - 917
     - 837
     - 293
     - 316
     - 390
     - 635
     - 288
     - 222
     - 225
     - 161
   * - Peak memory (MB)
     - 7,277
     - 7,706
     - 7,278
     - 7,238
     - 7,555
     - 7,063
     - 7,511
     - 7,449
     - 7,675
     - 7,686
     - 7,596
     - 7,533
     - 7,005

The macros are the twelve ``fakeram7_64x256`` instances. Run 1 failed in
``imt_llr_cond``, whose lane masks were then registered one stage earlier and
whose group sums became adder trees. Run 2 failed in ``imt_rx_framer``, from
the tracked grid offset through the 160-offset search and the lock decision to
the block-start lane of the delay line. For run 3 the framer registers its
block marks one cycle later and encodes the block-start lane in that extra
stage, so the framer delay became 9 cycles, and its search bounds are held as
160-bit thermometers instead of offsets. Run 4 followed the framer's split
into modules, the shadow-candidate fix for a settings write in the word of a
quality drop, and a single search above the held or recorded shadow bound. It
failed from the shadow flag through the 2:1 select of the shadow bound, the
search and the record select, which comes from the lock decision at the end of
the cycle. For run 5 the four record sources and the select are registered as
they are and merged after the register, so the late select no longer reaches
a 160-bit multiplexer. The framer alone then failed by 47.2 ps from the
registered select through the merged found flag to the shadow select of the
search, so for run 6 the found flag is merged before its register again,
while the wide sources stay merged after it. Run 6 also took the
constraints with the port reference pin described under "Constraints", and
its worst path runs from the quality drop to the end-of-block count of the
lock module.

Run 7, on commit f47ad29, took the erasure column rule of the conditioner and
the zero-reliability rule of the SISO lane, which came after run 6. Its worst
path runs from the shadow flag of the lock module
(``u_rx_framer.u_lock.frm_shadow_q``) to its end-of-block count. The layout
estimate of +2 ps is set by the path from the tag pipeline of the SISO lanes
to the beta register of the iteration controller (``u_iter_ctl.siso_in_beta``).
The reports of run 7 were not kept.

Run 8, on commit 0734ce1, took the erasure column counts of the conditioner
at a depth of 2 with 2-bit counters, and the lock module without the
unreachable wait of a pending hunt. No other RTL changed after run 7. The
table gives its worst path and the path that sets its layout estimate, as
``paths.rpt`` and ``estimate.rpt`` of the run show them. Cells counts the
cells between the start and end registers.

.. list-table:: Worst paths of run 8
   :header-rows: 1

   * - Path
     - Start point
     - End point
     - Slack (ps)
     - Cells
     - Largest fanouts
   * - Worst slack
     - ``u_rx_framer.u_quality.qd_drop_s3``
     - ``u_rx_framer.u_lock.frm_eob_lane_q[0]``
     - +267.2
     - 27
     - 326, 27, 23
   * - Layout estimate
     - ``u_siso.siso_tag_pipe[16][5]`` (bit 2 of the group)
     - ``u_iter_ctl.siso_in_beta[4]``
     - +17
     - 29
     - 374, 87, 70

The quality drop and the shadow flag are both inputs of the shadow select of
the framer's bound search (``take_shadow_early`` in ``imt_rx_framer_cand``),
which drives some 360 multiplexer bits, so the worst framer path starts at one
or the other from run to run and passes through that select. The other nine
of the ten worst paths of run 8 also start at the quality drop, and end in the
lock module or at the block marks of the delay line. The path of the layout
estimate runs from the group field of the last tag stage through the early
termination monitor (``imt_iter_term``), where the group selects the restart
and the check-matrix columns of all 1,024 cross-syndrome bits, then through
their zero test and the slot issue, which loads alpha, beta and the clip bound.

Run 9 is the release design, on commit f9686ea, whose RTL differs from
that of run 8 only in the reset value of ERASE_LIMIT (99), which the
registers and the conditioner read. Its worst path runs from the shadow flag
of the lock module (``u_rx_framer.u_lock.frm_shadow_q``) to its end-of-block
count (``frm_eob_cnt_q``) at +53.6 ps, the start point of run 7, and its
layout estimate of +13 ps is set by the path from the slot counter of the
iteration controller (``u_iter_ctl.slot_cnt``) to the input register of a
SISO lane (``u_siso.g_lane[3].u_lane.lane_y_s1``). The framer's RTL is the
same in runs 8 and 9, so the move of its worst path from +267.2 ps to
+53.6 ps comes from synthesis alone, as between runs 6 and 7.

Run 10, on commit 753814b, has the release RTL of run 9 and the port budgets
of section "Constraints" (70% of the period as external delay, the APB
response at 35% on each end). It meets the clock with +161.8 ps and no
failing endpoint, and its worst path again runs from the shadow flag of the
lock module to its end-of-block count. Its layout estimate misses by 60 ps on
paths from a register straight to an output of ``imt_top``: from
``u_out.rx_out_eob`` to ``rx_out_eob`` (-59.8 ps, three inverters),
``u_out.rx_out_status[16]`` to ``rx_out_status[16]`` (-35.0 ps) and
``u_tx.tx_step_q[0]`` to ``tx_in_eob`` (-25.8 ps). The estimate starts each of
these registers where it sits in an estimated clock tree (up to 400 ps after
the edge) but counts the output delay from the clock at the port, so these
paths do not get back the tree depth that the reference pin returns after
layout. They have no logic to shorten. The internal paths that the unit
layouts cannot time whole meet the estimate: from the tag pipeline of the SISO lanes to the beta register
of the iteration controller with +170.1 ps, and from the slot counter of the
iteration controller through a bank and the rotator into a SISO lane
(``u_siso.g_lane[6].u_lane.lane_rel_s1``) with +176.8 ps. The APB response
from ``psel`` to ``prdata[31]`` keeps +197.3 ps. Run 10 took 288 s on 3
threads with a peak of 7,686 MB, on a machine at a load of 6 to 20 on 8
cores.

Run 11, on commit 0beeeed, adds the framer's change that counts a released
block toward the quality drop only when it had a rival, and the matching
change of the output unit. It misses the clock by 23.5 ps, with a TNS of
-317.2 ps over 44 endpoints, all in the framer: from the shadow flag of the
lock module (``u_rx_framer.u_lock.frm_shadow_q``) to its end-of-block lane
(``frm_eob_lane_q``, 6 endpoints, -23.5 ps) and to the grid bound
(``frm_grid_above_q``, 36 endpoints, -13.2 ps and less), and to two bits of
``u_rx_framer.u_line.mark_sob_off_s4``. The path runs through 34 cells after
its start register, with fanouts of 25, 20 and 18 on its way. Runs 7, 9 and
10 had their worst path from the same start point and met it with +53.6 ps
or more, and the change added logic to the lock module, where the path
starts and ends. The layout estimate of run 11 is +41 ps, set by the path from the tag pipeline of the SISO lanes to
the beta register of the iteration controller, and the register-to-output
paths that limited the estimate of run 10 keep +52.5 ps and more. Between
runs 10 and 11 only the framer and the output unit changed, so the estimate
of these paths moves by about 100 ps from synthesis alone. Run 11 took 222 s
on 3 threads with a peak of 7,596 MB.

For run 12, on commit 9770a9e, the lock module makes each test of its
tracked position twice, once on the grid registers and once on the shadow
inputs (the marker lookup, the due and next-word counts, the start-side,
fired-limit and last-block compares), and the drop selects among the
finished results, so ``frm_shadow_q`` no longer runs through the 160-way
marker lookup. A proof of the old and new lock modules with every input free
found them equivalent. Run 12 also has the connection budgets of section
"Constraints", which apply to unit runs only. It meets the clock with
+157.9 ps and no failing endpoint, from ``frm_last_eob_lane_q`` to
``frm_eob_cnt_q`` of the lock module. Its layout estimate is +20 ps, on the
register-to-output path from ``u_tx.tx_slot_q`` to ``tx_in_eob``, and the
path from the slot counter through a bank and the rotator into a SISO lane
keeps +35.7 ps. Run 12 took 225 s on 3 threads with a peak of 7,533 MB.

Run 13, on commit fde5594, has the RTL of run 12, and ``paddr`` and
``pwdata`` join the APB ports at 35% of the period. It meets the clock with
+229.9 ps and no failing endpoint, from ``rx_in_erase`` to the erase count
of the framer's delay line. Its layout estimate of -127 ps is on the
register-to-output path from ``u_out.rx_out_eob`` to ``rx_out_eob``, which
has no logic: the estimate starts the register one estimated clock tree after
the edge but counts the output delay from the clock at the port, as for run
10. The next estimates are +30.8 ps (``align_q`` to ``prdata``) and +44.9 ps
(``tx_slot_q`` to ``tx_in_eob``). Run 13 took 161 s on 3 threads with a peak
of 7,005 MB.

.. list-table:: Units alone
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - TNS (ps)
     - Estimate (ps)
     - Cells
     - Flops
     - Area (um²)
   * - imt_rx_framer
     - 70.7
     - 0
     - 6
     - 58,481
     - 10,780
     - 8,449.6
   * - imt_llr_cond
     - 138.0
     - 0
     - 226
     - 25,932
     - 4,210
     - 3,545.3
   * - imt_iter_ctl
     - 145.6
     - 0
     - 12
     - 19,398
     - 1,821
     - 2,558.6
   * - imt_siso_lane
     - 528.9
     - 0
     - 402
     - 136,562
     - 24,815
     - 18,736.7
   * - imt_blk_bank
     - 126.6
     - 0
     - 8
     - 47,633
     - 13,312
     - 7,032.6
   * - imt_blk_ibuf
     - 962.4
     - 0
     - 1,103
     - 99 and 10 macros
     - 16
     - 15,187.0
   * - imt_out
     - 1,064.7
     - 0
     - 840
     - 13,113
     - 2,574
     - 1,819.9
   * - imt_tx
     - 428.6
     - 0
     - 504
     - 17,925
     - 3,833
     - 2,692.9
   * - imt_regs
     - 378.0
     - 0
     - 406
     - 4,453
     - 1,117
     - 715.0

The rows of the conditioner and the registers are from the synthesis that
``make pnr PNR_UNITS="imt_regs imt_llr_cond"`` ran on commit 3ec6e12, with
the RTL of run 9. The row of the framer is from the synthesis that
``make pnr PNR_UNITS="imt_llr_cond imt_rx_framer"`` ran on commit 0734ce1,
with the same framer RTL. The framer alone has its worst path from the shadow
flag of the lock module to its end-of-block count, through 34 cells, and the
same path sets its estimate. The row of the SISO lane is from the synthesis
that ``make pnr PNR_UNITS="imt_llr_cond imt_siso_lane"`` ran on commit
f47ad29, with the RTL of runs 7 to 9. The rows of ``imt_iter_ctl`` and
``imt_out`` are from before the FAIL_DIST field was added.
The area of ``imt_blk_ibuf`` is nearly all its ten macros. The estimates of
``imt_blk_bank`` and ``imt_iter_ctl`` are set by paths from an input port to
an output port or a register, which carry the port budget on both sides.

Failing paths
-------------

.. list-table::
   :header-rows: 1

   * - Run
     - Start point
     - End point
     - Slack (ps)
   * - Full design, run 2
     - ``u_rx_framer.frm_grid_off_q``, also ``frm_rec_next_q``
     - ``u_rx_framer.dl_sob_lane`` stages 4 to 8 and ``frm_eob_cnt_q``, 43
       endpoints
     - -103.2
   * - Full design, run 4
     - ``u_rx_framer.u_lock.frm_shadow_q``
     - ``u_rx_framer.u_cand.frm_rec_above_q``, 7 endpoints
     - -71.5
   * - Full design, run 11
     - ``u_rx_framer.u_lock.frm_shadow_q``
     - ``u_rx_framer.u_lock.frm_eob_lane_q`` and ``frm_grid_above_q``,
       ``u_rx_framer.u_line.mark_sob_off_s4``, 44 endpoints
     - -23.5

Runs 5 to 10, 12 and 13 have no failing path. The fixes are described
under "Results".

Layout
------

Layout runs synthesis and then the stock OpenROAD flow, through the router,
on one unit at a time, with ``syn/config.mk``, the unit's own settings in
``syn/pnr/`` and the constraints above. You lay out every unit and get the
table of results with::

    make pnr

``PNR_UNITS`` picks the units (``make pnr PNR_UNITS=imt_regs`` lays out one).
The results of a unit go to ``build/pnr/UNIT/`` and the table to
``build/pnr/summary.txt``. The units are run from small to large, and every
unit is run even when an earlier one fails.

.. list-table::
   :header-rows: 1

   * - Unit
     - Stands for
   * - ``imt_ram_sp``
     - One slot of the output buffer. The buffer has no module of its own, and
       each of its two slots is an instance of the RAM wrapper at its default
       size of 64 x 256, which is one macro.
   * - ``imt_blk_ibuf``
     - The input buffer with its ten macros and the load engine
   * - ``imt_regs``, ``imt_tx``, ``imt_iter_ctl``, ``imt_llr_cond``
     - The unit whole
   * - ``imt_blk_bank``
     - One working-block bank, of which each working block has 16
   * - ``imt_blk_asm``
     - The row assembler whole, with its staging registers and the
       ``asm_wr_data`` registers that drive the data pins of the input
       buffer's macros
   * - ``imt_siso_lane``
     - One SISO lane, of which ``imt_siso`` has 8
   * - ``imt_rx_framer``, ``imt_out``
     - The unit whole

A unit passes when all of the following hold:

* Every net with two or more pins has a routed wire.
* The detailed router ends with no violation.
* Setup and hold each show no negative slack and no failing endpoint at the
  slow corner (WC) and at the fast corner (BC), over every path group. These
  figures come from a report that the flow writes after its final report
  (``syn/pnr/corner_report.tcl``), because the final report gives each slack
  as the worst over both corners.
* The routed netlist is proved equal to the RTL (see Equivalence).

A missing report, a figure that cannot be read or a checker that did not
finish fails the unit, and ``make pnr`` fails when any unit fails.

Results
~~~~~~~

.. list-table:: Layout results (``make pnr``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Routing violations
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Area (um²)
     - Equivalent
     - Result
     - Layout (s)
     - Proof (s)
     - Commit
   * - ``imt_ram_sp``
     - 1,114
     - 1
     - 0
     - 419.0
     - 54.9
     - 449.4
     - 17.5
     - 1,611.3
     - yes
     - passed
     - 46
     - 1
     - 90db8ef
   * - ``imt_blk_ibuf``
     - 11,798
     - 10
     - 0
     - 135.2
     - 43.0
     - 274.8
     - 7.8
     - 16,386.0
     - yes
     - passed
     - 176
     - 1
     - 90db8ef
   * - ``imt_regs``
     - 6,056
     - 0
     - 0
     - 118.6
     - 17.4
     - 186.0
     - 9.6
     - 830.3
     - yes
     - passed
     - 50
     - 1
     - fde5594
   * - ``imt_tx``
     - 21,139
     - 0
     - 0
     - 146.3
     - 34.9
     - 222.2
     - 8.2
     - 2,941.7
     - yes
     - passed
     - 82
     - 10
     - 242f40a
   * - ``imt_iter_ctl``
     - 22,896
     - 0
     - 0
     - 126.2
     - 20.1
     - 420.3
     - 14.0
     - 2,802.7
     - yes
     - passed
     - 82
     - 13
     - dbf3109
   * - ``imt_llr_cond``
     - 33,816
     - 0
     - 0
     - 32.7
     - 11.0
     - 334.8
     - 4.9
     - 4,175.9
     - yes
     - passed
     - 91
     - 16
     - dbf3109
   * - ``imt_blk_bank``
     - 55,005
     - 0
     - 0
     - 47.5
     - 51.2
     - 281.4
     - 6.7
     - 7,691.3
     - yes
     - passed
     - 164
     - 11
     - 242f40a
   * - ``imt_siso_lane``
     - 158,573
     - 0
     - 0
     - 214.1
     - 26.3
     - 338.4
     - 11.1
     - 20,284.6
     - yes
     - passed
     - 276
     - 39
     - dbf3109
   * - ``imt_blk_asm``
     - 46,054
     - 0
     - 0
     - 13.3
     - 19.7
     - 348.5
     - 7.2
     - 5,378.7
     - yes
     - passed
     - 221
     - 12
     - 9770a9e
   * - ``imt_rx_framer``
     - 70,356
     - 0
     - 0
     - 218.8
     - 14.9
     - 342.1
     - 3.5
     - 9,343.2
     - yes
     - passed
     - 131
     - 43
     - 9770a9e
   * - ``imt_out``
     - 16,678
     - 0
     - 0
     - 389.3
     - 18.8
     - 552.6
     - 8.1
     - 2,116.1
     - yes
     - passed
     - 51
     - 3
     - 90db8ef

Slacks are in ps. Cells are the standard cells of the routed unit, with the
tap cells, port buffers and clock tree and without the fill cells. Area is
that of all instances, macros included. Layout is the time of the flow and
proof that of the routed-netlist proof. All eleven units pass. Every routed
netlist was proved equal to its RTL, every net was routed and the router left
no violation in any unit.

The rows come from five calls of ``make pnr``, on 3 threads
(``NUM_CORES=3 SYNTH_THREADS=3``) but the last on 2, of a shared 8-core
machine, so the times are upper bounds. The RTL is the same on the first
three commits, and a unit's constraints changed between them only where the
table below says so. Between dbf3109 and 9770a9e only the framer's RTL
changed, and that call laid it out again. Commit fde5594 changed only the
constraints of ``paddr`` and ``pwdata``.

.. list-table:: Calls of ``make pnr``
   :header-rows: 1

   * - Commit
     - ``PNR_UNITS``
     - Time
     - Outcome
   * - 90db8ef
     - all ten
     - 20 min 3 s
     - Four units pass. The other six miss setup on port paths under the
       uniform 70% budget.
   * - 242f40a
     - ``imt_regs imt_tx imt_iter_ctl imt_llr_cond imt_blk_bank
       imt_rx_framer``
     - 14 min 0 s
     - Five pass. ``imt_iter_ctl`` misses WC setup by 65.0 ps over 17
       endpoints, from ``siso_out_dec`` through the early termination
       monitor to ``siso_in_alpha`` and ``siso_in_beta``.
   * - dbf3109
     - ``imt_iter_ctl imt_llr_cond imt_siso_lane``
     - 9 min 15 s
     - All three pass, and the call exits without an error.
   * - 9770a9e
     - ``imt_rx_framer imt_blk_asm``
     - 7 min 9 s
     - Both pass. The framer has its split position tests (section
       "Results" of synthesis, run 12), and the row assembler joins the
       units.
   * - fde5594
     - ``imt_regs``
     - 54 s
     - Passes with ``paddr`` and ``pwdata`` in the APB group.

Commit 242f40a brought the connection budgets, and dbf3109 added the rows of
``siso_out_dec``, ``cnd_eob``, ``cnd_blk_*`` and ``frm_sob``, which changed
the constraints of the iteration controller, the conditioner and the SISO
lane. In the run on 242f40a the conditioner passed with +29.0 ps at WC. The
units of 90db8ef keep their figures, because neither their RTL nor their
constraints changed.

.. list-table:: The six units that missed under the uniform budget
   :header-rows: 1

   * - Unit
     - WC setup on 90db8ef (ps)
     - Worst path then
     - WC setup now (ps)
     - Worst setup path now
   * - ``imt_regs``
     - -335.4
     - ``rst_n`` to ``prdata[30]``
     - +118.6
     - To ``irq_status_q[5]``
   * - ``imt_tx``
     - -1,189.8
     - ``tx_in_sob`` to ``ev_tx_sync_err``
     - +146.3
     - To ``ev_tx_sync_err``
   * - ``imt_iter_ctl``
     - -351.3
     - ``siso_out_group[2]`` to ``siso_in_alpha[1]``
     - +126.2
     - To ``siso_in_beta[1]``
   * - ``imt_llr_cond``
     - -108.5
     - ``frm_llr[766]`` to ``cnd_mag_c1[613]``
     - +32.7
     - To ``cnd_mag_c1[346]``
   * - ``imt_blk_bank``
     - -1,545.1
     - ``bank_rd_entry[1]`` to ``bank_rd_c[45]``
     - +47.5
     - To ``bank_rd_r[261]``
   * - ``imt_rx_framer``
     - -218.0
     - ``cfg_align[52]`` to ``u_search.srch_hi_s2[364]``
     - +232.8
     - To ``frm_llr[121]``

The SISO lane was laid out again because its decision outputs
(``lane_out_dec``) now take 80%, and it passes with +214.1 ps at WC on one of
them, against +247.3 ps under the default. The bank keeps the smallest margin
of the units with a pass-through path, because its share
of the working-block read (550 ps) is only 78 ps above its read multiplexer
alone. The input buffer took three runs before the first call. With the
composed minimum delays, the data inputs (``asm_wr_data``, driven straight
from registers of ``imt_blk_asm``) reach the data pins of the macros, which
need 50 ps of hold, and the clock pin of a macro arrives about 26 ps after
the reference register at BC. The first run ended 9.3 ps short at BC on 6
endpoints, because hold repair stopped at its buffer limit. With repair aimed
15 ps past zero (``HOLD_SLACK_MARGIN``) it stopped there again and left 190
endpoints up to 13.7 ps short, so that setting was dropped. The unit now
repairs hold a second time after global routing with a higher buffer limit
and a 10 ps margin (``syn/pnr/imt_blk_ibuf_hold.tcl``, run as
``POST_GLOBAL_ROUTE_TCL``), places and routes the new buffers, and passes
with +7.8 ps at BC.

What no unit run covers
~~~~~~~~~~~~~~~~~~~~~~~

The unit runs check each unit against its own side of the budgets. They do
not check the following, which only the full design's synthesis
(``make synth``) times here:

* The logic outside every unit: the working-block glue with its entry logic
  and context select, the rotator, the SISO tag pipeline and the reset
  synchronizers and glue of ``imt_top``.
* The other side of some budgets. The tag pipeline of ``imt_siso`` must drive
  ``siso_out_valid`` to ``siso_out_pass`` within 450 ps, the reset
  synchronizers must deliver ``rst_n`` of the registers within 1,200 ps and
  ``rst_n`` of the transmitter within 400 ps, and the glue of the
  working-block read must fit in 300 ps before the bank and 200 ps after it.
* The wire shares. No run of the whole chip measures a wire between two
  units, so the 150 ps of the transmit events and the 400 ps of the bare
  register connections are assumptions.

The working blocks were also laid out as one block, with their 32 banks as
hard macros built from the bank's own layout and its timing views at both
corners, so that the entry logic, the context select and the rotators would
be placed and timed against the banks' pins. The block synthesizes to
137,310 glue cells around the 32 banks in 39 s. Global placement did not
converge in two runs (timing- and routability-driven, 50 minutes, diverging
with an estimated -58 ns; then with the banks fixed and plain placement,
overflow between 0.16 and 0.21 against 0.10 after 24 minutes), because the
rotators must route in the channels between the banks. This block has no
layout result. The path from the slot counter of the iteration controller
through the working blocks into ``lane_y_s1`` of a SISO lane was instead
timed from the synthesized netlists of the iteration controller, the working
blocks and one lane, with the bank's routed timing views, ideal clocks and no
wires (``syn/pnr/path/``). It keeps +1,003.3 ps at WC and +1,727.8 ps at BC.
Its arrival of 1,416.6 ps splits into 261 ps in the iteration controller,
326 ps in the unbuffered entry subtract with 16 loads, 503 ps in the bank's
read arc, 276 ps in the context select, rotator and transpose, and 52 ps in
the lane. This margin must hold the wires, buffering and clock skew across
the working blocks, which no run here measures.

The reference of the transmitter's RTL holds a constant x, so its proof lets
the netlist take any value where the RTL is unknown. The other proofs treat
an unknown of the RTL as a free input that the netlist must follow.

A copy of the routed ``imt_regs`` netlist with one AND gate changed into an OR
gate was reported not equivalent (exit 1) by the same proof.

Equivalence
-----------

The synthesized netlist of a unit is proved equal to its RTL by the
equivalence checker. You run the proof of one unit with::

    tools/equiv_unit.sh imt_regs rtl/imt_out_regs.f

The script synthesizes the unit as above and keeps the inner stages of
synthesis as hints, writes a reference of the RTL from the same sources and
libraries, and proves the netlist against it with ``clk`` as the only clock.
Registers need not pair one to one, but every power-up state of the netlist
must act like one of the RTL, and the netlist must agree with the RTL
whatever value an unknown in the RTL takes. The run passes only when the
checker exits with 0.

Given a third argument, the script proves that netlist instead and reuses the
synthesis that the layout started from for the reference and the hints.
``make pnr`` proves the routed netlist (``6_final.v``) of every unit this way
after its layout, and the Equivalent column of the layout results gives the
outcome. The routed netlist holds the clock tree, the hold and port buffers
and the cells that repair resized or rebuilt, and no fill or tap cells.

.. list-table:: Synthesized netlists
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Runtime (s)
   * - imt_regs
     - 4,443
     - equivalent
     - 11
   * - imt_out
     - 13,113
     - equivalent
     - 24

A copy of the ``imt_regs`` netlist with one AND gate changed into an OR gate
was reported not equivalent, with that gate named as the fault. The
synthesized netlists of the other units have not been proved on their own.
Their routed netlists have, as the layout results show.

Gate-level simulation
---------------------

The synthesized netlist of the full design is simulated at zero delay, with
the platform's cell models and their timing checks turned off. The netlist
is one flat module that holds every unit, the reset synchronizers and the RAM
wrappers, and only the ``fakeram7_64x256`` instances keep the project's own
simulation model. The simulator runs in four states, so every flop of the
netlist starts unknown (x). You run the gate-level tests after ``make synth``
with::

    make gate

The target runs the three tests below and stops at the first one that fails.

.. list-table::
   :header-rows: 1

   * - Test
     - Design
     - Testbench
   * - top_smoke
     - netlist of ``imt_top``
     - ``tb_top`` with ``+test=top_smoke``
   * - xstart
     - netlist of ``imt_top``
     - ``tb_xstart``
   * - xstart
     - RTL
     - ``tb_xstart``

A test fails when the netlist is missing, when it is older than a source that
synthesis read, when the simulator reports an error or runs past 1,800 s,
or when its log has no ``TEST PASSED`` line. The logs are written to
``build/gate/TEST.DESIGN/``. Set ``GATE_NETLIST`` to run another netlist of
``imt_top``. The simulator commands are described in ``tools/README.rst``.

Top-level test
~~~~~~~~~~~~~~

top_smoke runs on the netlist with the testbench, reference model and port
checks of the RTL run (chapter "Verification plan", section "Tests"). The
bound checkers are left out, because they reach into unit internals that the
flat netlist does not keep. Their package is still compiled, since the
testbench sets its startup hold.

Start from X
~~~~~~~~~~~~

``tb_xstart`` holds the three reset pins low from time 0 and releases them
one at a time, so that each domain is checked from its own first running
cycle. Cycle n ends with rising edge n, counted from 0. By the rules of the
interface specification (section "Resets") every domain is in reset from
cycle 2, and a pin sampled high at the edge ending cycle j lets its domain run
from cycle j + 2.

.. list-table::
   :header-rows: 1

   * - Pin
     - Sampled high in cycle
     - Domain runs from cycle
     - Outputs checked
   * - presetn
     - 20
     - 22
     - irq, pready, pslverr
   * - rx_rst_n
     - 27
     - 29
     - rx_out_valid, rx_out_sob, rx_out_eob, rx_lock
   * - tx_rst_n
     - 34
     - 36
     - tx_in_ready, tx_in_eob, tx_out_valid

One concurrent assertion for each output checks at the falling edge of every
cycle, from the first running cycle of its domain to cycle 1,600, that the
output is neither x nor z. While a domain is in reset, further assertions
check that pready, rx_out_valid, rx_lock, tx_in_ready and tx_out_valid are
held at 0, as the specification states.

The inputs keep every path moving. From the first running cycle of the
register domain the APB writes all ones to IRQ_MASK, then reads ID, an
unmapped address, STATUS and IRQ_STATUS in turn. The transmitter is offered a
random payload word in every cycle, with tx_in_sob on word 0 of each block,
and its coded stream is looped back to the receiver as clean LLRs of +4 and
-4. Within the 1,600 cycles the receiver locks and puts out nine blocks, and
irq rises with the lock. The test also fails when no transmitted block,
received block, lock, irq rise or ``pslverr`` was seen, because a path that
never moved would only show its reset values.

To show that the check can fail, a copy of the netlist of commit c826a8f was
made outside the repository with the reset pin of the flop
``u_regs.irq_status_q[2]`` (the sticky bit of uncorrectable blocks) tied
high, and run with ``tools/gate_sim.sh xstart COPY``. The test failed as it should: irq was x
from cycle 25, two cycles after the IRQ_MASK write, to cycle 253, when the
lock set bit 0 of IRQ_STATUS, and 229 assertions failed.

Results
~~~~~~~

The simulator's speed and memory on a netlist were first estimated with
units of commit 9c37166: top_smoke ran with the netlists of ``imt_regs`` and
``imt_tx`` in place of their RTL, then with all eight SISO lanes as netlists
too. These runs called the simulator directly on file lists that were not
kept. Their figures showed that the full design would run in minutes, so
the full netlist is run instead of a mix of units and RTL.

.. list-table:: Estimate with unit netlists in the RTL top level (top_smoke)
   :header-rows: 1

   * - Netlists in place of RTL
     - Netlist cells
     - Wall time (s)
     - Peak memory (MB)
   * - None, with the bound checkers
     - 0
     - 8.9
     - 502
   * - ``imt_regs`` and ``imt_tx``
     - 22,606
     - 5.9
     - 373
   * - ``imt_regs``, ``imt_tx`` and ``imt_siso_lane`` (8 instances)
     - 1,081,454
     - 8.4
     - 1,373

The latest netlist is that of run 12 of ``make synth`` (section "Results"),
2,851,428 cells of which 654,418 are flops, and 12 macros, on commit 9770a9e.
The figures below were measured by ``make gate`` on it, on a shared 8-core
machine running other jobs, so the times are upper bounds. The netlist of run
11 passed the same three tests in 31.9 s, 32.2 s and 1.8 s, the release
netlist of run 9 in 53 s, 52 s and 3.4 s, and the netlists of runs 8, 7, 6, 5
and 3 passed them too.

.. list-table:: Gate-level tests (``make gate``, netlist of run 12)
   :header-rows: 1

   * - Test
     - Design
     - Cycles
     - Wall time (s)
     - Peak memory (MB)
     - Result
   * - top_smoke
     - netlist
     - 1,411
     - 31.3
     - 4,108
     - passed
   * - xstart
     - netlist
     - 1,600
     - 29.3
     - 4,097
     - passed
   * - xstart
     - RTL
     - 1,600
     - 1.3
     - 334
     - passed

Only top_smoke and xstart have been run on the netlist. The netlist was not
annotated with delays, the routed netlists of the units have not been
simulated, and no netlist run started from a random two-state value.

Receiver synthesis
------------------

The whole receiver, imt_crx_top with rtl/imt_crx_top.f, is synthesized and
timed by ``make synth-crx`` with the FEC's constraints at 400 MHz and the
slow-corner libraries. The adaptation keeps its word-indexed sample and
error memories in registers, as its chapter describes, so the target raises
the synthesis memory limit for them. No receiver unit has been laid out.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst slack (ps)
     - TNS (ps)
     - Layout estimate (ps)
     - Cells
     - Flops
     - Area (um2)
     - Worst paths
   * - 1
     - -224.2
     - -112,722
     - -54
     - 2,109,601
     - 212,043
     - 288,944
     - phase search metrics, adaptation bank and error lanes, frequency
       detector, equalizer trees, demapper noise window
   * - 2
     - -67.6
     - -7,823
     - +37
     - 1,983,855
     - 270,082
     - 283,544
     - demapper scale multiply
   * - 3
     - -20.2
     - -324
     - +13
     - 2,012,508
     - 276,399
     - 287,611
     - cross product of the frequency detector's second squaring, 16
       endpoints
   * - 4
     - -20.9
     - -324
     - +57
     - 2,011,896
     - 276,399
     - 287,346
     - the same 16 endpoints
   * - 5
     - -32.8
     - -169
     - +21
     - 2,017,517
     - 278,712
     - 288,165
     - product stage of the phase search's derotation (X), 18 endpoints,
       behind the buffer tree of the sine register
   * - 6
     - -21.4
     - -35
     - -7
     - 2,017,146
     - 278,451
     - 288,373
     - the same stage (Y), 3 endpoints, behind the buffer tree of the
       factor s - c
   * - 7
     - +4.0
     - 0
     - +11
     - 2,015,406
     - 278,454
     - 287,710
     - none failing
   * - 8
     - +3.6
     - 0
     - +35
     - 2,015,713
     - 278,454
     - 287,835
     - none failing; the worst path ends at the outlier bound of the phase
       search's decision (X)
   * - 9
     - -4.1
     - -4.1
     - -181
     - 2,014,857
     - 278,454
     - 287,679
     - one endpoint of the product stage of the phase search's derotation
       (Y)
   * - 10
     - +126.0
     - 0
     - -153
     - 2,076,172
     - 278,966
     - 294,762
     - none failing; the nearest is the phase search's window minimum

Between the runs the failing paths were pipelined in the RTL: the phase
search's rotations and metrics, the adaptation's gradient products and
accumulators, the frequency detector's squares and CORDIC, the equalizer's
products and the demapper's noise window and scale multiply (split over two
stages, one cycle of latency). Each run took 6 to 12 minutes on 4 threads
of a shared machine, with a peak of about 4.9 GB. Run 4 had the pilot
unit's last changes (the waiting-output check and the loss-of-signal hold of
the acquisition count).

For run 5 the second squaring of the frequency detector was split into
three multiplier slices and a stage of its own, which cleared its 16
endpoints. The derotation of the phase search then failed instead. About
1.1 ns of its product stage was the buffer tree of the sine register, whose
bits each fed 42 multipliers, and register copies in the RTL would be
merged by synthesis. For run 6 the fine rotation took three products per
symbol, c (re + im), im (s - c) and re (c + s), so each registered factor
fed 21 multipliers. This cut the failing endpoints from 18 to 3 and the
TNS from -169 ps to -35 ps, but the stage still missed by 21.4 ps behind
the buffer tree of s - c. Runs 5 and 6 took 11 minutes each on 4 threads,
with a peak of 4.6 GB. Run 6 is on the RTL of this landing except the
frequency loop's count of fast updates, a few flops of control logic that
were added after it and have not been synthesized.

Runs 7 and 8 changed no timing path on purpose. Run 7 is on the RTL after
the register reset change, the weak-pilot rule and the frequency loop's
count of fast updates, and run 8 on the RTL of this landing, which adds the
slip confirmation through guarded weak pilots. Both meet 400 MHz at the
slow corner with no failing endpoint, by +4.0 ps and +3.6 ps, and the
derotation stage that failed run 6 no longer limited, by a small margin.
Between runs 6 and 7 the worst slack moved by 25 ps with no change on the
failing path, so synthesis's own variation from unrelated RTL changes is of
that order, and the margin must be checked again after every RTL change.
Each of the two runs took 3 to 5 minutes on 4 threads, with a peak of
4.5 GB.

Run 9, on commit fde5594, has the receiver RTL of run 8 and the port budgets
of section "Constraints" (70% of the period by default, the APB request and
response ports at 35%). It missed the clock by 4.1 ps at one endpoint of the
derotation's product stage (Y), and the decision's outlier bound kept
4.9 ps. It took 132 s on 2 threads with a peak of 3,991 MB.

Run 10, on commit 69c6036, meets 400 MHz with +126.0 ps and no failing
endpoint. Between runs 9 and 10 the stages that sat at the limit of what
synthesis builds were restructured in the RTL, with latency, ports and
every result unchanged. Synthesis here builds each adder as a ripple chain
of full adders, about 50 ps a bit, and for a product whose operand is
shared it recodes that operand once and drives the decoded selects to every
multiplier through single large gates. A stage that held such a decode and
a chain, or two chains in series, is slow by construction, so its slack
stays near the period and moves with unrelated changes. These stages are
restructured:

* Both derotations, the phase search's and the frequency unit's, form
  re c + im s and im c - re s, with the rounding half, from radix-4 Booth
  digits of the symbol's parts, recoded per symbol, so that only the factor
  registers fan out. Explicit 3:2 compressors reduce the rows to a
  carry-save pair in the product stage, and the next stage adds the pair
  and the pair less one side by side, selects by the sign of the second sum
  and saturates. The rows and the rounding are one set of functions in
  ``rtl/include/imt_crx_derot.vh``, with the factor taken as signed.
* The outlier bound of the phase search's decision is eight rows of the
  mean gated by the limit bits, with the floor in free bits of the first
  row, four compressor levels and one adder.
* The demapper's scale products are rows of the scale gated by the bits of
  each magnitude, reduced by compressors to one adder.

The 3:2 compressor and the tree that reduces any number of rows with it,
level by level, are in ``rtl/include/imt_crx_compress.vh`` and serve all
four stages.

.. list-table:: Restructured stages, worst slack
   :header-rows: 1

   * - Stage
     - Run 9 (ps)
     - Run 10 (ps)
   * - Phase search derotation, products (stage 9)
     - -4.1
     - +528.7
   * - Phase search derotation, add, round and saturate (stage 10)
     - +17.9
     - +756.7
   * - Phase search outlier bound
     - +4.9
     - +474.4
   * - Demapper scale products (d2)
     - +32.8
     - +529.2
   * - Frequency unit derotation, products (s4)
     - +116.6
     - +661.7
   * - Frequency unit derotation, add, round and saturate (s5)
     - +54.4
     - more than +800

The nearest paths of run 10 are the phase search's window minimum
(+126.0 ps) and the frequency detector's cross products (+159.7 ps). The
layout estimate of -153 ps is set by the APB response from ``pwdata`` to
``pslverr``, which the estimate starts from the clock at the port rather
than at a register. The run took 334 s on 4 threads with a peak of
4,512 MB, and ``SYNTH_NEAR_PS=800`` listed the endpoints within 800 ps of
the period.

The frequency unit's multiply stage shows why such a stage had to be
restructured rather than left with a small margin. With its RTL unchanged
it kept +116.6 ps in run 9 and +76.1 ps in three runs of the intermediate
RTL of this work, and it missed by 85.8 ps once its rounding stage, the
stage after it, was rebuilt. A path that synthesis does not press moves
further. The frequency unit's phase stage (``nco_phase_s2``), whose RTL did
not change, kept +155.0 ps in run 9, between +38.7 ps and +219.8 ps in the
intermediate runs, and +246.9 ps in run 10.

To find the stages nearest that limit, the same synthesis was run on the
RTL of run 10 with a copy of ``syn/imt_top.sdc`` whose ``clk_period`` is
2,250 ps (``SYNTH_SDC`` points ``make synth-crx`` at it). That probe is no
target of the design. It misses by 70.1 ps in the adaptation's tap
accumulators, 47.8 ps and 18.2 ps in two stages of the frequency detector's
cross products and 43.1 ps in the phase search's window minimum, and every
other stage meets it. Those four stages are the ones to restructure first
if the margin must grow.
