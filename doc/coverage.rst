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

You run the whole measurement with ``make coverage``, which calls
``scripts/coverage.py``. The builds and runs go to
``$(BUILD_DIR)/coverage``. The script prints the commit it measures, one line
per build and per run, then the tables below, and writes them to
``report.txt`` with the merged data (``merged.dat``) and annotated sources
(``annotated/``) beside it.

.. list-table::
   :header-rows: 1

   * - Variable or option
     - Effect
   * - ``JOBS``
     - Builds and runs at once (``--jobs``). A built testbench runs its tests
       ahead of the builds still waiting.
   * - ``COVERAGE_THREADS``
     - Threads of one build (``--threads``), 2 by default.
   * - ``COVERAGE_SKIP``
     - Tests left out (``--skip``), names or prefixes ending in ``*``.
       ``top_long*`` by default.
   * - ``--only siso,framer``
     - Measures the named tests alone. The targets and cover points are
       still checked, so such a call fails.
   * - ``--report-only``
     - Counts again from the runs of the last call without building or
       running.

The run fails when a testbench does not build, when a test fails, times out
or leaves no coverage data, when a required cover point is missing, when a
unit or the total misses the target, or when ``rtl/`` or ``dv/`` changes while
the run is in progress. A file that carries coverage points in a built model
but none in the passing runs also fails it. Only passing runs are merged.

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
measurement. Whether the targets are met without them has not been measured
yet.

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
  drive it whole. The build also unrolls loops of up to 1024 passes
  (``--unroll-count 1024``).
- Of two non-blocking writes to one variable in one time step of a timed loop
  (an enable cleared after ``@(posedge clk)`` and set again at the top of the
  next pass), it can keep the earlier one. Write each driven signal once per
  time step, and drive a signal that several threads share from one process.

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

Testbench code in ``dv/`` is not measured.

Results
-------

One call of ``make coverage`` with ``JOBS=2`` and ``COVERAGE_THREADS=2`` ran
on commit 9b4f3ea, on a shared 8-core machine at a load average of 20 to 38,
and took 3,543 s. It merged 44 passing runs, every test of ``dv/tests.list``
but the ``top_long`` runs, which are left out by default. No run failed. The
call failed on one cover point, because ``top_review`` does not reach
``reset_tx_in_traffic``, which the test plan requires of it (``top_resets``
does reach a transmit reset in traffic). Commit 9b4f3ea is older than the
release candidate: its SISO lane still held the constant register bits, and
its framer still merged the record sources before their register. The call
was not repeated on the release candidate, so these figures are not of the
released RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines (%)
     - Branches (%)
     - Target
   * - imt_rx_framer
     - 100.0
     - 97.8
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
     - 99.4
     - met

The uncovered code was four ``else`` arms of ``imt_rx_framer_lock.v`` and one
line of ``imt_tx.v``. The build times of the testbenches are below.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Build (s)
   * - tb_siso
     - 758
   * - tb_top
     - 879
   * - tb_framer
     - 807
   * - tb_blk_buf
     - 342
   * - tb_tx
     - 93
   * - tb_iter_ctl
     - 80
   * - tb_cond
     - 1,614
   * - tb_out
     - 472
   * - tb_regs
     - 52

The conditioner testbench compiles into about 65 MB of C++ and the framer
testbench into about 62 MB, against 19 MB for the output unit. The unrolling
of testbench loops (``--unroll-count 1024``) is the likely cause and has not
been checked.

Cover points
------------

The top-level tests print every cover point they hit as ``cover NAME: COUNT``.
The script collects them from the passing runs and checks each point against
the tests that require it in the chapter Verification plan, section Cover
points. A test named there that is not in ``dv/tests.list`` fails the run.

