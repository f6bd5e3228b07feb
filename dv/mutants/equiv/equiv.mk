# Equivalence proofs of surviving mutants

.PHONY: equiv

equiv:
	$(PYTHON) scripts/mutants.py equiv --table dv/mutants/table.tsv --jobs $(JOBS)

# Rerun the proofs before the mutants that rely on them
mutants: equiv
