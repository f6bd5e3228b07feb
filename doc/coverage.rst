Coverage
========

Line and branch coverage is measured with Verilator, because the simulator
that runs the regression counts none. The testbenches of ``dv/tests.list``
are built in Verilator with ``--coverage-line`` and run on the seeds of that
list. The data of the passing runs is merged with ``verilator_coverage``, and
the figures are counted per file of ``rtl/`` and summed per unit. The target
is 90% of the lines and 90% of the branch arms of every unit and of the whole
design.

Running
-------

You run the measurement with ``make coverage``, which calls
``scripts/coverage.py``. ``make ci`` runs it after ``make test``, whose logs
it reads for the cover points of the tests it leaves out. The
builds and runs go to ``$(BUILD_DIR)/coverage``. The script prints the
commit it measures, one line per build and per run, then the tables below,
and writes them to ``report.txt`` with the merged data (``merged.dat``) and
annotated sources (``annotated/``) beside it.

.. list-table::
   :header-rows: 1

   * - Variable or option
     - Effect
   * - ``JOBS``
     - Processor slots of the call (``--jobs``), the number of cores by
       default. Verilating a testbench takes one slot, compiling its C++
       takes up to ``COVERAGE_THREADS`` of the free slots, and a run takes
       one.
   * - ``COVERAGE_THREADS``
     - Most jobs of one C++ compile (``--threads``), 4 by default and never
       more than ``JOBS``.
   * - ``COVERAGE_SKIP``
     - Runs left out (``--skip``), test names, prefixes ending in ``*``, or
       a name and seed (``framer:2``). By default the throughput runs
       (``top_long*``), top_zero_rows1 to top_zero_rows7, top_zero_mag4,
       seeds 2 and 3 of the framer and SISO unit tests, and the receiver's
       tests (``crx_*``). ``make coverage-full`` leaves out the throughput runs
       and the receiver's tests.
   * - ``COVERAGE_CRX_RUNS``
     - List of the receiver's runs (``--add-list``),
       ``dv/coverage/crx_runs.list`` by default, in the format of
       ``dv/tests.list``. Its runs are added whatever ``COVERAGE_SKIP``
       says, with their plusargs after those of the test's ``.args`` file.
       ``COVERAGE_FULL_CRX_RUNS`` names the list of ``make coverage-full``,
       the same one by default.
   * - ``COVERAGE_PLANS``
     - Test plans whose "Cover points" table is required (``--plan``),
       ``doc/verification.rst`` by default. A plan without that section
       fails the call.
   * - ``--test-logs DIR``
     - Logs of ``make test`` (``$(BUILD_DIR)/sim`` by default). The cover
       points of a test that is left out and named in the test plan are read
       from its runs there, which must have passed.
   * - ``--only siso,framer``
     - Measures the named tests alone. The targets and cover points are
       still checked, so such a call fails.
   * - ``--report-only``
     - Counts again from the runs of the last call without building or
       running.

The testbench with the most runs, the top level, is verilated first. A
compile goes ahead of a verilation and a verilation ahead of a run, and a
compile starts on the free slots it finds, so no slot waits for a build. In the
2-processor CI run of commit 36af95e the front end took 184 s of the 510 s
that the FEC's top level took to build, on one thread, and the C++ compile
the rest. No process of the calls in Results
has passed 1.3 GB, so two builds of 4 threads and the runs beside them stay
well under 16 GB.

The call fails when a testbench does not build, when a test fails, times out
or leaves no coverage data, when a required cover point is missing, when a
unit or the total misses the target, or when ``rtl/`` or ``dv/`` changes
while the call is in progress. A file that carries coverage points in a
built model but none in the passing runs also fails it. Only passing runs
are merged. A test of ``dv/known_failures.list`` that fails is reported with
its reason and does not fail the call, but its data and cover points are
left out. A cover point required of a test that was not run in either
simulator, or whose log in ``make test`` is missing or did not pass, fails
the call.

The all-zero runs from start rows 16 to 127 and at LLR magnitude 4 take the
same lines and branch arms as top_zero_rows0, at other start rows, so
``make coverage`` leaves them out to keep CI within its time. The CI call on
commit cb5061a without them counted the same 869 of 870 lines and 628 of 628
branch arms as the call with all 48 runs in Results. Their cover
points still count, from their runs in ``make test``. Seeds 2 and 3 of the
framer and SISO unit tests hit exactly the lines and branch arms of seed 1,
because Verilator starts every run from the zero state, and in the
2-processor CI run of commit 36af95e they took 560 s of the step's run
time. Counted again from that run's data without them, the figures and
every cover-point row were the same (869 of 870 lines, 628 of 628 branch
arms), so ``make coverage`` leaves them out too.

The report ends with a table of the merged runs, longest first, that gives
the points each run hits, the points that no other run hits and the rows of
the test plans that name its test. Use it to find a run that adds nothing
before you leave one out of ``make coverage``. A run left out stays in
``make coverage-full``, and the README says why it was left out.

What is counted
---------------

Verilator places a line point on every block of procedural statements and a
branch point on every arm of an ``if`` (with its implicit ``else``), of a
``case`` and of a conditional operator.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted as
   * - Lines
     - Source lines of procedural blocks. A line is covered when every block
       that holds it ran at least once. Continuous assignments carry no point.
   * - Branches
     - Arms of ``if``, ``case`` and ``?:`` in procedural code, each covered
       when it was taken at least once.

Counts are summed over all instances of a module and over the unit and
top-level testbenches, so a line in one of the eight SISO lanes is covered
when any lane runs it. Code in a generate branch that no parameter selects is
not elaborated and carries no point.

Tests in the set
----------------

Every test of ``dv/tests.list`` is in the set except the 2,000-block
throughput runs ``top_long`` to ``top_long_s4``. Each of them simulates about
206,000 cycles of clean-channel traffic, which the shorter top-level tests
already carry, and together they would take longer than the rest of the
measurement. Whether the targets are met without them has not been measured.

Differences from the regression
-------------------------------

The coverage build differs from the simulator runs of ``make test`` in these
ways:

- Verilator randomizes the whole model or nothing, testbench included, so
  every coverage run starts from the zero state, including the entries that
  the regression starts from a random state.
- The model is compiled at ``-O1``. At Verilator's default ``-Os`` the SISO
  lane alone takes hours to compile, and at ``-O0`` the testbenches run about
  fifteen times slower.
- Verilator stops at the first ``$error`` or failed assertion, so a failing
  run ends early and leaves no usable data.

Verilator 5.052 differs from the simulator in two ways that a testbench must
avoid, because both silently change what the design sees:

- It drops non-blocking writes to a variable bit select inside a loop of more
  than 64 passes in a timed task. Build the word in a local variable and
  drive it whole. Raising Verilator's loop unrolling instead multiplies the
  C++ of every loop in the RTL and the testbenches (see Build time).
- Of two non-blocking writes to one variable in one time step of a timed loop
  (an enable cleared after ``@(posedge clk)`` and set again at the top of the
  next pass), it can keep the earlier one. Write each driven signal once per
  time step, and drive a signal that several threads share from one process.

Build time
----------

The build time follows the size of the C++ that Verilator writes. Earlier
builds unrolled every loop of up to 1,024 passes (``--unroll-count 1024``)
for the sake of one testbench loop, which multiplied the C++ of the RTL
loops and of the testbenches. That loop now drives whole words, and the
builds keep Verilator's default unrolling. The C++ below was written by
Verilator with the flags of the script from the RTL of commit 42065f8,
without compiling it.

.. list-table::
   :header-rows: 1

   * - Testbench
     - C++ unrolled to 1,024 (MB)
     - C++ at the default (MB)
   * - tb_top
     - 152.7
     - 122.7
   * - tb_siso
     - 121.5
     - 98.9
   * - tb_cond
     - 65.3
     - 4.6
   * - tb_framer
     - 63.2
     - 36.3
   * - tb_blk_buf
     - 19.5
     - 9.6
   * - tb_out
     - 19.0
     - 2.6
   * - tb_iter_ctl
     - 9.0
     - 6.5
   * - tb_tx
     - 2.4
     - 2.1
   * - tb_regs
     - 1.2
     - 1.2

Most of the C++ of ``tb_top`` and ``tb_siso`` is the SISO lane, which
Verilator writes once per lane rather than once per module (93 MB of the
99 MB of ``tb_siso``). Each lane reads its own slice of the wide SISO
buses, and the bound checkers inside it print their own instance path, so
the eight copies differ and are not merged. The lane shrinks by less than a
fifth without the unrolling, so these two builds remain the longest.

Verilator's default output split already cuts the C++ into files of at most
4 MB, which the threads of a build compile in parallel. At ``-Og`` a file of
the lane compiled in about 7 s against 9 s at ``-O1``, but the run time at
``-Og`` was not measured, so the builds stay at ``-O1``.

Built by hand with the flags of the script, the conditioner testbench, the
largest gain, took 859 s with the unrolling (26 s in Verilator and 833 s of
C++ on 2 threads) and 70 s without it on the same 2 threads, at a load
average near 15 on the shared machine.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists the code left out, each entry with its
reason. Only code that is never part of the product is excluded.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - ``rtl/macros/fakeram7_64x256.v``
     - Simulation model of the SRAM macro. Layout places the platform macro.
   * - ``position_coef`` and ``check_mask`` in ``rtl/imt_tx_enc.v``
     - Constant functions that build the parity masks at elaboration. They
       become no logic, so simulation never runs them.
   * - ``sum_width`` and ``sum_offset`` in ``rtl/imt_siso_cand.v``
     - Constant functions that size and place the packed pattern sums at
       elaboration. They become no logic, so simulation never runs them.

Testbench code in ``dv/`` is not measured.

Results
-------

``make coverage JOBS=4`` on commit 6c662ea, with 4 threads a build, took
1,522 s on the shared 8-core machine at a load average of 4 to 22 from other
work, and no process of it passed 1,122 MB. The testbenches were built one at
a time, so the runs began only after the last build. All 48 runs passed and
were merged, ``top_random_long`` seed 1 among them, and every required cover
point was hit at its count. That test was a known issue before the column
rule was set to a depth of 2, because Verilator's random draw holds a noisy
block whose erasure burst wipes two rows. The call passed with these figures.
The same call on commit 8597d41, before the reset ERASE_LIMIT and the erasure
test changed, gave the same figures in 2,068 s.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines (%)
     - Branches (%)
     - Target
   * - imt_rx_framer
     - 100.0
     - 100.0
     - met
   * - imt_llr_cond
     - 100.0
     - 100.0
     - met
   * - imt_blk_buf
     - 100.0
     - 100.0
     - met
   * - imt_siso
     - 100.0
     - 100.0
     - met
   * - imt_iter_ctl
     - 100.0
     - 100.0
     - met
   * - imt_out
     - 100.0
     - 100.0
     - met
   * - imt_regs
     - 100.0
     - 100.0
     - met
   * - imt_tx
     - 97.9
     - 100.0
     - met
   * - All of ``rtl/``
     - 99.9
     - 100.0
     - met

Of the 870 lines and 628 branch arms counted, one line was not run, the
``default`` arm of ``imt_tx.v`` described below. In this call the framer's own
testbench took every branch arm of the framer, and the top-level tests alone
took 98.1% of them. The report (``report.txt``) also gives each unit's figures
from the unit and the top-level testbenches apart.

An earlier call, the coverage step of one ``.ci/run`` on a clean clone of
commit dc67f92 (``make coverage`` with ``JOBS=8`` on the idle machine), took
681 s and reached 99.9% of the lines and 99.4% of the branch arms, with 97.5%
of the framer's branches.

In the CI call on dc67f92 the framer's own testbench reached 92.4% of its
branches, and the top-level tests brought it to 97.5%. Four ``else`` arms of
``imt_rx_framer_lock.v`` were not taken. Three of them need a block start of
the locked grid that is not framed, because the previous framed block has not
ended, and a miss or a last miss on that block's marker. These arms are
reachable. A quality drop that falls between a block start marked one word
ahead and its marker word, with a FRAMER write on the next word, restarts the
hunt at the start of that word. With LOCK_COUNT at 1 a match below the marker
offset then locks inside the flagged block, and the next grid block starts
inside it too. The framer test now runs this case at UNLOCK_COUNT 1 and 2 and
takes all three arms. The fourth arm waited on a pending grid position past
one word. A drop sets that position only after a start marked one word ahead,
so it is always due in the next word. ``make formal`` proves this for the lock
module with every input free, and the arm has been removed. The framer test
also gained a verify miss below a true marker in the same word, whose hunt
goes on to verify, an arm that only the top-level tests took before. On commit
0734ce1 ``scripts/coverage.py --only framer`` (the script of ``make
coverage``, on 2 jobs) measured 100.0% of the framer's lines and branches from
its own testbench. The call on 8597d41 above measured the same over all tests.

The line of ``imt_tx.v`` not run is the ``default`` arm of the step state,
which the two-bit register never reaches with its three states.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Build with the unrolling, older call (s)
     - Build, CI call on dc67f92 (s)
     - Build, call on 6c662ea (s)
   * - tb_top
     - 879
     - 232
     - 242
   * - tb_siso
     - 758
     - 201
     - 234
   * - tb_framer
     - 807
     - 121
     - 219
   * - tb_out
     - 472
     - 33
     - 45
   * - tb_blk_buf
     - 342
     - 31
     - 37
   * - tb_cond
     - 1,614
     - 30
     - 51
   * - tb_tx
     - 93
     - 17
     - 20
   * - tb_iter_ctl
     - 80
     - 18
     - 27
   * - tb_regs
     - 52
     - 15
     - 21

The older call built on 2 threads at a load average of 20 to 38, the CI
call on 4 threads a build with two builds at a time on an idle machine, and
the call on 6c662ea on 4 threads a build with one build at a time beside the
other work of the machine, so the columns differ in more than the unrolling.

Cover points
------------

The top-level tests print every cover point they hit as ``cover NAME: COUNT``.
The script collects them from the passing runs and checks each point against
the tests that require it in the chapter Verification plan, section Cover
points. A number in parentheses after a point is the least count that the
test must reach. A test with several seeds hits a point when any of its
passing seeds does, and the report gives the largest count of its seeds. A
test named there that is not in ``dv/tests.list`` fails the call.

Receiver runs
-------------

The receiver's tests of ``dv/tests.list`` are left out of the set, because
Verilator draws other channels from the same seeds than the simulator, so a
receiver run in Verilator is a different test from the one in ``make
test``. ``make coverage`` runs the list ``dv/coverage/crx_runs.list``
instead, and requires the cover points of the chapter "Receiver
verification plan", section "Cover points", from those runs.

The list was chosen from 43 candidate runs in one Verilator build of
``tb_crx_top``: every top-level receiver test of the regression but the
gap and slip tests (which need a build with the twin receiver), more seeds
of the random and loss-of-signal tests, random runs with a lane margin of 0
and 255, and the step and sample-slip tests at SLIP_CONFIRM 1 and 3. Each passing run took 6 to 21 processor seconds,
and 41 for the 58,544 words of ``crx_top_long``. Three failed:
``crx_top_los_return`` seed 1 (a known issue of the receiver, in the
README) and ``crx_top_random`` seeds 4, 8 and 11, whose scenario does not
randomize in Verilator. The list keeps the fewest runs that take
every line, branch arm and cover point that any candidate takes, and
prefers a directed test to a drawn one where both reach a point. No
top-level run is shortened, because each one spends about 8,500 words on
acquisition and then only the span its checks need. Two unit runs are
added: the registers testbench, for the register write rules and counter
saturation, and the pilot unit testbench, for the acquisition timeouts and
the hold, which no top-level run reaches. The top-level runs alone reached
88.4% of the lines and 88.5% of the branch arms of ``imt_crx_acq`` and
79.0% of the branch arms of ``imt_crx_regs``.

No receiver code is excluded.

``make coverage JOBS=2 COVERAGE_SKIP='*' COVERAGE_PLANS=doc/crx_verification.rst``
on commit 1d90327, pinned to 6 processors of the shared machine at a load
average of 10 to 15 from other work, runs the receiver's list alone. It took
331 s of wall time and 560 processor seconds (540 user, 20 system), and no
process passed 908 MB. The builds took 176 s (``tb_crx_top``), 40 s
(``tb_crx_regs``) and 47 s (``tb_crx_pilot``), the 19 runs up to 15 s each.
All 19 runs passed, every one of the 61 required receiver cover points was
hit, and the call passed with the figures below. Earlier calls on longer
lists took 480 s to 662 s at loads of up to 35, with the same figures but for
the six lines that the register unit gained with review findings RX13 and
RX14 in between.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines (%)
     - Branches (%)
     - Target
   * - imt_crx_in
     - 100.0
     - 100.0
     - met
   * - imt_crx_fir
     - 100.0
     - 100.0
     - met
   * - imt_crx_nco
     - 98.5
     - 93.1
     - met
   * - imt_crx_bps
     - 100.0
     - 100.0
     - met
   * - imt_crx_pilot
     - 100.0
     - 99.4
     - met
   * - imt_crx_acq
     - 100.0
     - 92.3
     - met
   * - imt_crx_adapt
     - 97.9
     - 98.3
     - met
   * - imt_crx_demap
     - 100.0
     - 99.0
     - met
   * - imt_crx_regs
     - 100.0
     - 100.0
     - met
   * - All receiver files
     - 99.4 (995 of 1,001)
     - 97.9 (699 of 714)
     - met

Six directed runs were added to the list after that call: the singularity
test, the test that crosses each register write kind with a forced slip
and a lock loss, the wait-step test, acquisition at +500 MHz, and
``crx_top_los_return`` seed 1, whose Verilator draw had lost lock after the
relock until the frequency detector's full gain was counted over updates
made with the signal present. The same call on the merged receiver with
these 24 runs, at 4 jobs on 6 processors of the shared machine, took 432 s
of wall time. Every run passed, the figures above were unchanged but for
``imt_crx_acq`` (100.0% of lines, 92.9% of branch arms) and
``imt_crx_nco`` (98.6% and 93.3%), and the points that the added runs reach
(the singularity from a directed test, the crossings with a slip and a
lock loss, the hold of CMA) are now required in the chapter "Receiver
verification plan".

The target is per unit, so two files below 90% do not miss it:
``imt_crx_adapt_grad.v`` (88.2% of its lines) and ``imt_crx_nco_loop.v``
(85.5% of its branch arms). The code not reached is listed below. All of it
can be reached, and none of it is excluded.

.. list-table::
   :header-rows: 1

   * - Code
     - Not reached because
   * - Count saturation in ``imt_crx_acq.v`` (lines 85 and 86)
     - The state and acquisition counts saturate after 65,535 releases in
       one state or unlocked. No run of the list spends more than 24,384
       words in CMA or 2,245 words locked
   * - Clamps of ``imt_crx_adapt_bank.v``, ``imt_crx_adapt_grad.v`` and
       ``imt_crx_nco_derot.v``, a TAP_LOAD of the code -2048
     - No run drives an accumulator, a gradient or a derotated symbol to its
       bound, or stages the most negative tap code
   * - Noise estimate above its 16-bit range in ``imt_crx_demap_noise.v``
     - No run drives the mean squared error beyond that range
   * - ``imt_crx_nco_loop.v``: the frequency limits at FREQ_INIT and in the
       loop, the gain ramp at its top, a zero shift and a reload that
       changes target while pending
     - No run of the list sets FREQ_INIT beyond the limit or drives the
       loop to 1.05 GHz. The ``crx_nco`` unit testbench was not measured
   * - Negation of the most negative symbol code in ``imt_crx_pilot.v``
     - The phase search never releases that code in these runs
