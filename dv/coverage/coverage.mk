# Coverage target

COVERAGE_DIR ?= $(BUILD_DIR)/coverage

# Compile each testbench on 4 of the JOBS processor slots, so that two builds share 8 cores
COVERAGE_THREADS ?= 4

# Leave out the 2,000-block throughput runs, which take about an hour each in Verilator
COVERAGE_SKIP ?= top_long*

# Keep the default goal of the including Makefile
coverage_default_goal := $(.DEFAULT_GOAL)

coverage:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_DIR) --jobs $(JOBS) \
	  --threads $(COVERAGE_THREADS) --skip '$(COVERAGE_SKIP)'

.DEFAULT_GOAL := $(coverage_default_goal)
