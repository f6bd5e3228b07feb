# Coverage target

COVERAGE_DIR ?= $(BUILD_DIR)/coverage

# Compile the C++ of each testbench on up to 4 of the JOBS processor slots, so that two
# compiles share 8 cores. A compile takes the free slots it finds, and verilation takes one.
COVERAGE_THREADS ?= 4

# Leave out the 2,000-block throughput runs, which take about an hour each in Verilator, the
# all-zero runs past the first, which take the same lines and branch arms at other start
# rows, and the all-zero runs with magnitudes drawn per position, to keep CI within its time.
# Their cover points are read from the logs of make test. Leave out seeds 2 and 3 of the
# framer and SISO unit tests too, whose runs hit exactly the points of seed 1 in Verilator,
# which starts every run from the zero state. The receiver's tests of the regression list are
# left out as well, because Verilator draws other channels from the same seeds, so a run there
# is a different test from the one in make test. The receiver's runs for coverage are named in
# their own list instead.
COVERAGE_SKIP ?= top_long*,top_zero_vary*,top_zero_rows1,top_zero_rows2,top_zero_rows3,top_zero_rows4,top_zero_rows5,top_zero_rows6,top_zero_rows7,top_zero_mag4,framer:2,framer:3,siso:2,siso:3,crx_*
COVERAGE_FULL_SKIP ?= top_long*,crx_*

# Receiver runs, in the format of the regression list, and the receiver's runs of
# make coverage-full, the same unless a list of its own is given
COVERAGE_CRX_RUNS ?= dv/coverage/crx_runs.list
COVERAGE_FULL_CRX_RUNS ?= $(COVERAGE_CRX_RUNS)

# Test plans whose cover-point tables are required
COVERAGE_PLANS ?= doc/verification.rst doc/crx_verification.rst

COVERAGE_ARGS = --build $(COVERAGE_DIR) --jobs $(JOBS) --threads $(COVERAGE_THREADS) \
                $(addprefix --plan ,$(COVERAGE_PLANS))

# Keep the default goal of the including Makefile
coverage_default_goal := $(.DEFAULT_GOAL)

.PHONY: coverage coverage-full

coverage:
	$(PYTHON) scripts/coverage.py $(COVERAGE_ARGS) --skip '$(COVERAGE_SKIP)' \
	  --add-list $(COVERAGE_CRX_RUNS)

# Every run of the list but the throughput runs, outside CI
coverage-full:
	$(PYTHON) scripts/coverage.py $(COVERAGE_ARGS) --skip '$(COVERAGE_FULL_SKIP)' \
	  --add-list $(COVERAGE_FULL_CRX_RUNS)

.DEFAULT_GOAL := $(coverage_default_goal)
