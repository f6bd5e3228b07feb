# Formal proofs, one SymbiYosys run per sby file and task

FORMAL_DIR  := dv/formal
FORMAL_SBY  := $(wildcard $(FORMAL_DIR)/*.sby)
FORMAL_OUT   = $(BUILD_DIR)/formal

.PHONY: formal

# List every run first, then start them JOBS at a time
formal:
	@mkdir -p $(FORMAL_OUT)
	@runs=""; \
	for file in $(notdir $(FORMAL_SBY)); do \
	  name=$${file%.sby}; \
	  tasks=$$(cd $(FORMAL_DIR) && sby --dumptasks $$file) || { echo "formal: $$file has no readable tasks"; exit 1; }; \
	  [ -n "$$tasks" ] || tasks=none; \
	  for task in $$tasks; do \
	    run=$$name; [ $$task = none ] || run=$${name}__$$task; \
	    runs="$$runs formal-run-$$run"; \
	  done; \
	done; \
	echo "formal: $$(echo $$runs | wc -w) runs on $(JOBS) jobs"; \
	$(MAKE) --no-print-directory -k -j $(JOBS) $$runs

# A run name holds the sby file's stem, then two underscores and the task, if any
formal-run-%: FORCE
	@name=$*; file=$${name%%__*}.sby; task=; \
	case $$name in *__*) task=$${name#*__};; esac; \
	run=$${name%%__*}$${task:+_$$task}; \
	echo "formal: $$run"; \
	start=$$(date +%s); \
	if (cd $(FORMAL_DIR) && sby -f $$file $$task -d $(FORMAL_OUT)/$$run > $(FORMAL_OUT)/$$run.log 2>&1); then \
	  echo "formal: $$run passed ($$(( $$(date +%s) - start )) s)"; \
	else \
	  grep -h "DONE\|failed assertion\|returned" $(FORMAL_OUT)/$$run.log | tail -n 4; \
	  echo "formal: $$run FAILED or undecided (log $(FORMAL_OUT)/$$run.log)"; \
	  exit 1; \
	fi
