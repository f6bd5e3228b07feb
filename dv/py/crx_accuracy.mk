# Receiver accuracy runs and their short checks

.PHONY: crx-accuracy crx-pycheck crx-phase-share

CRX_ACC_AWGN ?= 12 13 14 15 16
CRX_ACC_REFERENCE ?= 14 15 16 17 18

crx-accuracy:
	@mkdir -p $(BUILD_DIR)/crx_accuracy
	$(PYTHON) dv/py/crx_float_model.py --channel awgn --esn0 $(CRX_ACC_AWGN) \
	  --csv $(BUILD_DIR)/crx_accuracy/float_awgn.csv
	$(PYTHON) dv/py/crx_float_model.py --channel reference --esn0 $(CRX_ACC_REFERENCE) \
	  --words 24000 --cma-words 14000 --skip-words 4000 \
	  --csv $(BUILD_DIR)/crx_accuracy/float_reference.csv

crx-pycheck:
	$(PYTHON) dv/py/crx_float_model.py --channel awgn --esn0 16 --check

crx-phase-share:
	$(PYTHON) dv/py/crx_phase_share.py
