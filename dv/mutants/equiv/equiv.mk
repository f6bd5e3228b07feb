# Equivalence proofs of surviving mutants

.PHONY: equiv

# Run the FEC's and the receiver's proofs in one call, so that they share the job slots
equiv:
	$(PYTHON) scripts/mutants.py equiv --table dv/mutants/table.tsv --equivalent dv/mutants/equivalent.txt \
	  --table dv/mutants/crx_table.tsv --equivalent dv/mutants/crx_equivalent.txt --jobs $(JOBS)

# Rerun the proofs before the mutants that rely on them, unless the caller has just run them
# as a step of its own
EQUIV_FIRST ?= equiv
mutants: $(EQUIV_FIRST)
