Coverage
========

Line and branch coverage is measured with Verilator, because the simulator
that runs the regression counts none. Every testbench of ``dv/tests.list`` is
built in Verilator with ``--coverage-line`` and run on the seeds of that list.
The data of the passing runs is merged with ``verilator_coverage``, and the
figures are counted per file of ``rtl/`` and summed per unit. The target is
90% of the lines and 90% of the branch arms of every unit.

Running
-------

You run the whole measurement with ``make coverage``, which calls
``scripts/coverage.py``. The build and the runs go to
``$(BUILD_DIR)/coverage``. To measure some tests only, call the script with
``--only siso,framer``. The script prints one line per build and per run,
then the tables below, and writes them to ``report.txt`` with the merged data
(``merged.dat``) and annotated sources (``annotated/``) beside it.

The run fails when a testbench does not build, when a test fails or leaves no
coverage data, when a required cover point is missing, when a unit misses
the target, or when ``rtl/`` or ``dv/`` changes while the run is in progress.
A file that carries coverage points in a built model but none in the passing
runs also fails it. Only passing runs are merged.

What is counted
---------------

Verilator places a line point on every block of procedural statements and a
branch point on every arm of an ``if`` (with its implicit ``else``), of a
``case`` and of a conditional operator. The figures are:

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

Differences from the regression
-------------------------------

The coverage build differs from the simulator runs of ``make test`` in two
ways. Verilator randomizes the whole model or nothing, testbench included,
so every coverage run starts from the zero state, including the entries that
the regression starts from a random state. Verilator 5.052 also drops
non-blocking writes to a variable bit select inside a loop of more than 64
passes in a testbench task, so the build unrolls loops of up to 1024 passes
(``--unroll-count 1024``).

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

The figures below come from one call of ``scripts/coverage.py``, the script
behind ``make coverage``, on the tests of ``dv/tests.list`` before the
``top_long`` entries were added, recounted with the current exclusions. That
call merged 27 passing runs. The blk_buf and iter_ctl unit testbenches and
``top_resets`` failed in Verilator, and the sources changed while it ran, so
the call itself failed and the figures are provisional. The blk_buf and
iter_ctl units are measured by the top-level tests alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines (%)
     - Branches (%)
     - Target
   * - imt_rx_framer
     - 100.0
     - 96.7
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

``imt_top.v`` has no procedural code, and ``imt_ram_sp.v`` has none in the
generate branches that the design selects, so neither carries a point.

Cover points
------------

The top-level tests print every cover point they hit as ``cover NAME: COUNT``.
The script collects them from the passing runs and checks each point against
the tests that require it in the chapter Verification plan. In the call
above every required point was hit except ``reset_tx_in_traffic`` in
``top_review``, which that test does not reach, and the points required by
``top_resets``, which failed.
