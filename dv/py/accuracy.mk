# RTL accuracy curve

.PHONY: accuracy-rtl

accuracy-rtl:
	@mkdir -p $(BUILD_DIR)/accuracy
	$(PYTHON) dv/py/imt_float_model.py --csv $(BUILD_DIR)/accuracy/float.csv
	$(PYTHON) scripts/ber_rtl.py --build $(BUILD_DIR) --runner $(SIM_RUN) --jobs $(JOBS)
