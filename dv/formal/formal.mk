# Formal proofs, one SymbiYosys run per sby file and task

FORMAL_DIR  := dv/formal
FORMAL_SBY  := $(wildcard $(FORMAL_DIR)/*.sby)
FORMAL_OUT   = $(BUILD_DIR)/formal

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_OUT)
	@status=0; \
	for file in $(notdir $(FORMAL_SBY)); do \
	  name=$${file%.sby}; \
	  tasks=$$(cd $(FORMAL_DIR) && sby --dumptasks $$file); \
	  [ -n "$$tasks" ] || tasks=none; \
	  for task in $$tasks; do \
	    run=$$name; [ $$task = none ] || run=$${name}_$$task; \
	    args=$$file; [ $$task = none ] || args="$$file $$task"; \
	    echo "formal: $$run"; \
	    if (cd $(FORMAL_DIR) && sby -f $$args -d $(FORMAL_OUT)/$$run > $(FORMAL_OUT)/$$run.log 2>&1); then \
	      echo "formal: $$run passed"; \
	    else \
	      grep -h "DONE\|failed assertion\|returned" $(FORMAL_OUT)/$$run.log | tail -n 4; \
	      echo "formal: $$run FAILED or undecided (log $(FORMAL_OUT)/$$run.log)"; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status
