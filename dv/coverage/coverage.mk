# Coverage target

COVERAGE_DIR ?= $(BUILD_DIR)/coverage

# Compile each testbench on 4 of the JOBS processor slots, or on all of them when there are
# fewer, so that two builds share 8 cores
COVERAGE_THREADS ?= 4

# Leave out the 2,000-block throughput runs, which take about an hour each in Verilator, and
# the all-zero runs past the first, which take the same lines and branch arms at other start
# rows. Their cover points are read from the logs of make test. The receiver's runs are left
# out too, because its coverage is not yet part of the plan, and Verilator draws other channels
# from the same seeds, so a run there is a different test from the one in make test.
COVERAGE_SKIP ?= top_long*,top_zero_rows1,top_zero_rows2,top_zero_rows3,top_zero_rows4,top_zero_rows5,top_zero_rows6,top_zero_rows7,top_zero_mag4,crx_*

# Keep the default goal of the including Makefile
coverage_default_goal := $(.DEFAULT_GOAL)

.PHONY: coverage coverage-full

coverage:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_DIR) --jobs $(JOBS) \
	  --threads $(COVERAGE_THREADS) --skip '$(COVERAGE_SKIP)'

# Every run of the list but the throughput runs, outside CI
coverage-full:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_DIR) --jobs $(JOBS) \
	  --threads $(COVERAGE_THREADS) --skip 'top_long*,crx_*'

.DEFAULT_GOAL := $(coverage_default_goal)
