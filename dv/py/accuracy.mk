# Accuracy runs outside CI

.PHONY: accuracy-rtl erasure-trial

ERASURE_SEED ?= 1
ERASURE_ARGS ?=

accuracy-rtl:
	@mkdir -p $(BUILD_DIR)/accuracy
	$(PYTHON) dv/py/imt_float_model.py --csv $(BUILD_DIR)/accuracy/float.csv
	$(PYTHON) scripts/ber_rtl.py --build $(BUILD_DIR) --runner $(SIM_RUN) --jobs $(JOBS)

erasure-trial:
	$(PYTHON) dv/py/erasure_trial.py --jobs $(JOBS) --seed $(ERASURE_SEED) $(ERASURE_ARGS)
