# Imatra-TPC build and regression

include tools/tools.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/py/accuracy.mk
include dv/py/crx_accuracy.mk
include dv/py/crx_accuracy_rtl.mk

BUILD_DIR ?= $(CURDIR)/build
export BUILD_DIR
JOBS ?= $(shell nproc)
PYTHON ?= python3

LINT_TOPS := imt_top imt_siso_lane imt_blk_bank imt_crx_top

# File list of each linted top, the FEC's by default
LINT_LIST = $(if $(filter imt_crx_%,$(1)),rtl/imt_crx_top.f,rtl/imt_top.f)

# Tops that the elaboration check reads, each with its file list
ELAB_TOPS := imt_top:rtl/imt_top.f imt_crx_top:rtl/imt_crx_top.f

# Layout units, small to large, with the framer and output unit last
PNR_UNITS ?= imt_ram_sp imt_blk_ibuf imt_regs imt_tx imt_iter_ctl imt_llr_cond \
             imt_blk_bank imt_blk_asm imt_siso_lane imt_rx_framer imt_out
VERILATOR_LINT = verilator --lint-only -Wall -Wno-DECLFILENAME \
                 +incdir+rtl/include rtl/imt_lint.vlt
FORMAT_FILES := $(sort $(wildcard rtl/*.v rtl/lib/*.v rtl/macros/*.v))
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: all ci ci-lane lint test long pycheck elab elab-one mutants synth synth-crx pnr coverage formal accuracy clean

all: lint test elab

# CI runs in two lanes side by side, so that each lane fills the processors that the
# other leaves idle in its tail. Coverage follows the tests, whose logs it reads.
CI_LANE_TESTS := lint test pycheck elab coverage
CI_LANE_PROOFS := formal equiv mutants
CI_STEPS := $(CI_LANE_TESTS) $(CI_LANE_PROOFS)
CI_TIME = /usr/bin/time -f "%e %U %S" -o $(BUILD_DIR)/ci/$$step.time

ci:
	@mkdir -p $(BUILD_DIR)/ci
	@rm -f $(BUILD_DIR)/ci/*.time $(BUILD_DIR)/ci/*.status
	@echo "ci: $(JOBS) jobs a lane, lanes: $(CI_LANE_TESTS); $(CI_LANE_PROOFS)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory ci-lane CI_LANE="$(CI_LANE_TESTS)" & tests=$$!; \
	$(MAKE) --no-print-directory ci-lane CI_LANE="$(CI_LANE_PROOFS)" & proofs=$$!; \
	wait $$tests; wait $$proofs; \
	echo "ci: step times, wall and processor seconds"; \
	status=0; \
	for step in $(CI_STEPS); do \
	  if [ ! -s $(BUILD_DIR)/ci/$$step.time ] || [ "$$(cat $(BUILD_DIR)/ci/$$step.status 2>/dev/null)" != 0 ]; then \
	    status=1; result=FAILED; \
	  else \
	    result=passed; \
	  fi; \
	  tail -n 1 $(BUILD_DIR)/ci/$$step.time 2>/dev/null | \
	    awk -v step=$$step -v result=$$result '{ printf "ci-time: %-9s wall %6.0f s  processor %6.0f s  %s\n", step, $$1, $$2 + $$3, result }'; \
	done; \
	echo "ci-time: total wall $$(( $$(date +%s) - start )) s on $(JOBS) processors"; \
	exit $$status

# Run the steps of one lane in turn, each timed, and mark every output line with its step
ci-lane:
	@for step in $(CI_LANE); do \
	  echo "ci: step $$step"; \
	  { $(CI_TIME) $(MAKE) --no-print-directory $$step EQUIV_FIRST=; echo $$? > $(BUILD_DIR)/ci/$$step.status; } 2>&1 | \
	    sed -u "s/^/[$$step] /"; \
	  tail -n 1 $(BUILD_DIR)/ci/$$step.time | \
	    awk -v step=$$step '{ printf "ci-time: %s wall %.0f s, processor %.0f s\n", step, $$1, $$2 + $$3 }'; \
	done

# The format check runs first and reports every file that differs from the formatter's
# output, and the target fails on any of them after the linters have run.
lint:
	@mkdir -p $(BUILD_DIR)/lint
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@echo "lint: format of $(words $(FORMAT_FILES)) RTL files against $(VERIBLE_FORMAT)"
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  if ! $(VERIBLE_FORMAT) $$file > $(BUILD_DIR)/lint/format.v; then \
	    echo "lint: $$file not formatted, the formatter failed"; status=1; \
	  elif ! cmp -s $$file $(BUILD_DIR)/lint/format.v; then \
	    echo "lint: $$file differs from the formatter's output"; status=1; \
	  fi; \
	done; \
	echo $$status > $(BUILD_DIR)/lint/format.status
	@echo "lint: verilator and slang on each shipped build, $(JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(LINT_RUNS)
	@if [ "$$(cat $(BUILD_DIR)/lint/format.status)" != 0 ]; then \
	  echo "lint: FAILED, files above differ from the formatter"; exit 1; \
	fi
	@echo "lint: clean"

LINT_RUNS := $(addprefix lint-verilator-,$(LINT_TOPS)) $(addprefix lint-slang-,$(LINT_TOPS))

# Print each linter's report whole when it ends, so parallel reports do not interleave
lint-verilator-%: FORCE
	@$(VERILATOR_LINT) -f $(call LINT_LIST,$*) --top-module $* > $(BUILD_DIR)/lint/verilator_$*.log 2>&1; \
	status=$$?; cat $(BUILD_DIR)/lint/verilator_$*.log; \
	if [ $$status = 0 ]; then echo "lint: verilator $* clean"; else echo "lint: verilator $* FAILED"; fi; \
	exit $$status

lint-slang-%: FORCE
	@slang -q -f $(call LINT_LIST,$*) --top $* > $(BUILD_DIR)/lint/slang_$*.log 2>&1; \
	status=$$?; cat $(BUILD_DIR)/lint/slang_$*.log; \
	if [ $$status = 0 ]; then echo "lint: slang $* clean"; else echo "lint: slang $* FAILED"; fi; \
	exit $$status

# Allow each simulation an hour of wall time, because the 2,000-block run on one processor
# of a loaded machine took more than the runner's default of 20 minutes. The cycle
# watchdog of every test still ends a hang.
SIM_TIMEOUT ?= 3600
MUTANT_TIMEOUT ?= 1800
export SIM_TIMEOUT MUTANT_TIMEOUT

test:
	$(PYTHON) scripts/run_tests.py --list dv/tests.list --jobs $(JOBS)

# Throughput runs of 2,000 blocks at every setting, outside CI
long:
	$(PYTHON) scripts/run_tests.py --list dv/tests_long.list --jobs $(JOBS)

PYCHECK_RUNS := pycheck-tables pycheck-encoder pycheck-drop pycheck-margin \
                pycheck-crx-prbs pycheck-crx-tables pycheck-crx-llr pycheck-crx-float \
                pycheck-crx-phase

.PHONY: $(PYCHECK_RUNS)

pycheck:
	@echo "pycheck: galois checks of the code tables, single-error decoding and encoder, the quality-drop margin and the erasure-burst table margin; the receiver's pilot sequences, constant tables, LLR formulas, floating-point model and phase search share"
	@mkdir -p $(BUILD_DIR)/pycheck
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(PYCHECK_RUNS)

pycheck-tables:
	@mkdir -p $(BUILD_DIR)/pycheck
	$(SIM_RUN) siso 5 +dump_single=$(BUILD_DIR)/pycheck/single.txt
	$(PYTHON) dv/py/check_code_tables.py --single-dump $(BUILD_DIR)/pycheck/single.txt

pycheck-encoder:
	@mkdir -p $(BUILD_DIR)/pycheck
	$(SIM_RUN) tx 5 +tx_dump=$(BUILD_DIR)/pycheck/tx.txt
	$(PYTHON) dv/py/check_encoder.py --tx-dump $(BUILD_DIR)/pycheck/tx.txt

pycheck-drop:
	$(PYTHON) dv/py/drop_margin.py

pycheck-margin:
	$(PYTHON) dv/py/table_margin.py

pycheck-crx-prbs:
	@mkdir -p $(BUILD_DIR)/pycheck
	$(SIM_RUN) crx_prbs_dump 1 +prbs_dump=$(BUILD_DIR)/pycheck/crx_prbs.txt
	$(PYTHON) dv/py/check_crx_prbs.py --prbs-dump $(BUILD_DIR)/pycheck/crx_prbs.txt

pycheck-crx-tables:
	$(PYTHON) dv/py/check_crx_tables.py

pycheck-crx-llr:
	$(PYTHON) dv/py/check_crx_llr.py

pycheck-crx-float: crx-pycheck

pycheck-crx-phase: crx-phase-share

elab:
	@echo "elab: synthesis reads each whole design"
	@mkdir -p $(BUILD_DIR)/elab
	@for pair in $(ELAB_TOPS); do \
	  top=$${pair%%:*}; list=$${pair#*:}; \
	  echo "elab: $$top"; \
	  $(MAKE) --no-print-directory elab-one ELAB_TOP=$$top ELAB_LIST=$$list || exit 1; \
	done
	@echo "elab: no latch, loop, undriven or multiply driven net"

elab-one:
	$(ELAB_CMD) > $(BUILD_DIR)/elab/$(ELAB_TOP).log 2>&1 || { cat $(BUILD_DIR)/elab/$(ELAB_TOP).log; exit 1; }
	@cat $(BUILD_DIR)/elab/$(ELAB_TOP).log

mutants:
	$(PYTHON) scripts/mutants.py check-lines --table dv/mutants/table.tsv --table dv/mutants/framer_bugs.tsv
	$(PYTHON) scripts/mutants.py run --table dv/mutants/table.tsv --bugs dv/mutants/framer_bugs.tsv --runner $(MUTANT_RUN) --jobs $(JOBS) --ci
	$(PYTHON) scripts/mutants.py check-lines --table dv/mutants/crx_table.tsv
	$(PYTHON) scripts/mutants.py run --table dv/mutants/crx_table.tsv --runner $(MUTANT_RUN) \
	  --units-file dv/mutants/crx_ci_units.txt --waivers dv/mutants/crx_waivers.txt \
	  --equivalent dv/mutants/crx_equivalent.txt --jobs $(JOBS) --ci

synth:
	$(SYNTH_TOP)

# The receiver alone; its adaptation holds its word-indexed delay memories in registers
synth-crx:
	SYNTH_MEMORY_LIMIT=65536 $(SYNTH_TOP) imt_crx_top rtl/imt_crx_top.f

pnr:
	@echo "pnr: layout of $(PNR_UNITS)"
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(PNR_UNIT) $$unit || status=1; \
	done; \
	$(PYTHON) scripts/pnr_report.py --build-dir $(BUILD_DIR) --equiv-dir $(EQUIV_ROUTED_DIR) \
	  --output $(BUILD_DIR)/pnr/summary.txt $(PNR_UNITS) || status=1; \
	exit $$status

accuracy:
	@mkdir -p $(BUILD_DIR)/accuracy
	$(PYTHON) dv/py/imt_float_model.py --csv $(BUILD_DIR)/accuracy/float.csv
	$(PYTHON) dv/py/imt_fixed_model.py --csv $(BUILD_DIR)/accuracy/fixed.csv
	$(PYTHON) dv/py/ber_compare.py $(BUILD_DIR)/accuracy/float.csv $(BUILD_DIR)/accuracy/fixed.csv

clean:
	rm -rf $(BUILD_DIR)

# Run the pattern rules of parallel steps every time
FORCE:

include dv/mutants/equiv/equiv.mk

# Gate-level runs of the synthesized top level, outside CI
GATE_NETLIST ?= $(BUILD_DIR)/synth/imt_top/netlist.v

.PHONY: gate

gate:
	@echo "gate: top_smoke and the start from X on $(GATE_NETLIST), and the start from X on the RTL"
	$(GATE_SIM) top_smoke $(GATE_NETLIST)
	$(GATE_SIM) xstart $(GATE_NETLIST)
	$(GATE_SIM) xstart rtl
