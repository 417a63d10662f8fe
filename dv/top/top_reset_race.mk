# Unit soft resets raced against unit reads

.PHONY: test-top-reset-race test-top-reset-race-sim test-top-reset-race-verilator test-top-reset-race-no-hst \
	test-top-reset-race-no-hst-sim test-top-reset-race-no-hst-verilator

$(eval $(call TOP_TEST_RULES,reset-race,+TIMEOUT=400000))

# The same test on the build without the histogram unit, on the file list and builds of test-top-no-hst
TOP_RACE_NO_HST_SIM := $(TOP_NO_HST_BUILD)/reset-race-sim-$(SEED)
TOP_RACE_NO_HST_VERILATOR := $(TOP_NO_HST_BUILD)/reset-race-verilator-$(SEED)

test-top-reset-race-no-hst: test-top-reset-race-no-hst-sim test-top-reset-race-no-hst-verilator

test-top-reset-race-no-hst-sim: no-hst-files
	@echo "test-top-reset-race-no-hst: simulator, 16 channels, HAS_HST = 0, seed $(SEED)"
	rm -rf $(TOP_RACE_NO_HST_SIM) && mkdir -p $(TOP_RACE_NO_HST_SIM)
	$(call SIM_RUN,$(TOP_NO_HST_TB),tb_hl_tdc,$(SEED),-G HAS_HST=0 +TEST=reset-race +SEED=$(SEED) \
		+OUT=$(TOP_RACE_NO_HST_SIM) +TARGET=test-top-reset-race-no-hst-sim +TIMEOUT=200000 \
		$(call SIM_TWO_STATE,$(SEED),hl_tdc))
	python3 dv/top/check_top.py --simulator simulator $(TOP_RACE_NO_HST_SIM)

test-top-reset-race-no-hst-verilator: no-hst-files $(TOP_NO_HST_VERILATOR_BIN)
	@echo "test-top-reset-race-no-hst: Verilator, 2 channels, HAS_HST = 0, seed $(SEED)"
	rm -rf $(TOP_RACE_NO_HST_VERILATOR) && mkdir -p $(TOP_RACE_NO_HST_VERILATOR)
	$(call VERILATOR_EXEC,$(TOP_NO_HST_VERILATOR),tb_hl_tdc) \
		+TEST=reset-race +SEED=$(SEED) +verilator+error+limit+1000 +OUT=$(TOP_RACE_NO_HST_VERILATOR) \
		+TARGET=test-top-reset-race-no-hst-verilator +TIMEOUT=200000 2>&1 | tee $(TOP_RACE_NO_HST_VERILATOR)/output.txt
	$(call VERILATOR_NO_ERRORS,$(TOP_RACE_NO_HST_VERILATOR)/output.txt)
	python3 dv/top/check_top.py --channels 2 --simulator Verilator $(TOP_RACE_NO_HST_VERILATOR)
