# Receiver accuracy on the RTL, outside CI

.PHONY: crx-accuracy-rtl

CRX_RTL_AWGN ?= 13.75 14 14.25 14.5 14.75
CRX_RTL_REFERENCE ?= 13.75 14 14.25 14.5 14.75
CRX_RTL_TRACKING ?= 14.5
CRX_RTL_SEEDS ?= 1 2 3 4 5
CRX_RTL_JOBS ?= 4
CRX_RTL_OPTIONS ?=

crx-accuracy-rtl:
	@mkdir -p $(BUILD_DIR)/crx_accuracy_rtl
	$(PYTHON) dv/py/crx_ber_rtl.py --awgn $(CRX_RTL_AWGN) --reference $(CRX_RTL_REFERENCE) \
	  --tracking $(CRX_RTL_TRACKING) --seeds $(CRX_RTL_SEEDS) --jobs $(CRX_RTL_JOBS) $(CRX_RTL_OPTIONS) \
	  --build $(BUILD_DIR)/crx_accuracy_rtl --csv $(BUILD_DIR)/crx_accuracy_rtl/crx_ber_rtl.csv
