# Receiver accuracy on the RTL, outside CI

.PHONY: crx-accuracy-rtl

CRX_RTL_AWGN ?= 13 13.5 14 14.5 15
CRX_RTL_REFERENCE ?= 13.5 14 14.5 15 15.5
CRX_RTL_TRACKING ?= 14.5
CRX_RTL_SEED ?= 1
CRX_RTL_JOBS ?= 4

crx-accuracy-rtl:
	@mkdir -p $(BUILD_DIR)/crx_accuracy_rtl
	$(PYTHON) dv/py/crx_ber_rtl.py --awgn $(CRX_RTL_AWGN) --reference $(CRX_RTL_REFERENCE) \
	  --tracking $(CRX_RTL_TRACKING) --seed $(CRX_RTL_SEED) --jobs $(CRX_RTL_JOBS) \
	  --build $(BUILD_DIR)/crx_accuracy_rtl --csv $(BUILD_DIR)/crx_accuracy_rtl/crx_ber_rtl.csv
