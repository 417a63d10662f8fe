# Top-level tests of the histogram and table storage

.PHONY: test-top-storage test-top-table-load test-top-table-load-sim test-top-table-load-verilator

test-top-storage: test-top-hst-storage test-top-table-load

# Neighbouring bins in consecutive clocks and one bin hit every 2 to 5 clocks, in every bank
$(eval $(call TOP_TEST_RULES,hst-storage,+TIMEOUT=200000))

# Table loads and swaps under traffic, checked with the tables the host writes
TABLE_LOAD_ARGS := +TIMEOUT=200000

test-top-table-load: test-top-table-load-sim test-top-table-load-verilator

test-top-table-load-sim:
	@echo "test-top-table-load: simulator, seed $(SEED)"
	mkdir -p $(TOP_LEVEL_BUILD)/table-load-sim-$(SEED)
	$(call SIM_RUN,$(TOP_TB),tb_hl_tdc,$(SEED),+TEST=table-load +SEED=$(SEED) \
		+OUT=$(TOP_LEVEL_BUILD)/table-load-sim-$(SEED) +TARGET=test-top-table-load-sim $(TABLE_LOAD_ARGS) \
		$(call SIM_TWO_STATE,$(SEED),hl_tdc))
	python3 dv/top/check_storage.py --simulator simulator $(TOP_LEVEL_BUILD)/table-load-sim-$(SEED)

test-top-table-load-verilator: $(TOP_VERILATOR_BIN)
	@echo "test-top-table-load: Verilator, seed $(SEED)"
	mkdir -p $(TOP_LEVEL_BUILD)/table-load-verilator-$(SEED)
	$(call VERILATOR_EXEC,$(TOP_LEVEL_VERILATOR),tb_hl_tdc) +TEST=table-load +SEED=$(SEED) \
		+verilator+error+limit+1000 +OUT=$(TOP_LEVEL_BUILD)/table-load-verilator-$(SEED) \
		+TARGET=test-top-table-load-verilator $(TABLE_LOAD_ARGS) \
		2>&1 | tee $(TOP_LEVEL_BUILD)/table-load-verilator-$(SEED)/output.txt
	$(call VERILATOR_NO_ERRORS,$(TOP_LEVEL_BUILD)/table-load-verilator-$(SEED)/output.txt)
	python3 dv/top/check_storage.py --simulator Verilator $(TOP_LEVEL_BUILD)/table-load-verilator-$(SEED)
