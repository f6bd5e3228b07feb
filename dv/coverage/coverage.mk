# Coverage target

COVERAGE_DIR ?= $(BUILD_DIR)/coverage

# Keep the default goal of the including Makefile
coverage_default_goal := $(.DEFAULT_GOAL)

coverage:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_DIR) --jobs $(JOBS)

.DEFAULT_GOAL := $(coverage_default_goal)
