# Histogram and coincidence unit test

HST_TB := dv/unit/hst/tb_hl_hst.f
HST_BUILD := $(BUILD)/test/hst
HST_BINS := 256
HST_FULL_BINS := 16384
HST_CHECK = python3 dv/unit/hst/check_hst.py

.PHONY: test-hst test-hst-simulator test-hst-sim test-hst-full test-hst-verilator

test-hst: test-hst-simulator test-hst-verilator

# The simulator half, a row of its own in the test list so that it runs beside the Verilator half
test-hst-simulator: test-hst-sim test-hst-full

# The log is removed first so that a stale one can never pass
test-hst-sim:
	@echo "test-hst: simulator, $(HST_BINS) bins, seed $(SEED), random start state"
	rm -rf $(HST_BUILD)/sim && mkdir -p $(HST_BUILD)/sim
	$(call SIM_RUN,$(HST_TB),tb_hl_hst,$(SEED),-G BINS=$(HST_BINS) $(call SIM_TWO_STATE,$(SEED),hl_hst) \
		+seed=$(SEED) +out=$(HST_BUILD)/sim)
	$(HST_CHECK) $(HST_BUILD)/sim/hst.log

test-hst-full:
	@echo "test-hst: simulator, $(HST_FULL_BINS) bins, seed $(SEED), random start state"
	rm -rf $(HST_BUILD)/full && mkdir -p $(HST_BUILD)/full
	$(call SIM_RUN,$(HST_TB),tb_hl_hst,$(SEED),-G BINS=$(HST_FULL_BINS) $(call SIM_TWO_STATE,$(SEED),hl_hst) \
		+seed=$(SEED) +rounds=1 +out=$(HST_BUILD)/full)
	$(HST_CHECK) $(HST_BUILD)/full/hst.log

test-hst-verilator:
	@echo "test-hst: Verilator, $(HST_BINS) bins, seed $(SEED)"
	rm -rf $(HST_BUILD)/verilator-run && mkdir -p $(HST_BUILD)/verilator-run
	$(call VERILATOR_RUN,$(HST_TB),tb_hl_hst,$(HST_BUILD)/verilator,--assert -GBINS=$(HST_BINS) \
		$(VERILATOR_UNOPTIMIZED)) \
		+seed=$(SEED) +out=$(HST_BUILD)/verilator-run
	$(HST_CHECK) $(HST_BUILD)/verilator-run/hst.log

# Measurement contexts on the same bus driver
MSR_BUS_TB := dv/unit/hst/tb_hl_msr.f
MSR_BUS_CHECK = python3 dv/unit/hst/check_msr.py

.PHONY: test-msr-bus test-msr-bus-sim test-msr-bus-verilator

test-msr-bus: test-msr-bus-sim test-msr-bus-verilator

test-msr-bus-sim:
	@echo "test-msr-bus: simulator, seed $(SEED), random start state"
	rm -rf $(HST_BUILD)/msr-sim && mkdir -p $(HST_BUILD)/msr-sim
	$(call SIM_RUN,$(MSR_BUS_TB),tb_hl_msr,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_msr) \
		+seed=$(SEED) +out=$(HST_BUILD)/msr-sim)
	$(MSR_BUS_CHECK) $(HST_BUILD)/msr-sim/msr.log

test-msr-bus-verilator:
	@echo "test-msr-bus: Verilator, seed $(SEED)"
	rm -rf $(HST_BUILD)/msr-verilator-run && mkdir -p $(HST_BUILD)/msr-verilator-run
	$(call VERILATOR_RUN,$(MSR_BUS_TB),tb_hl_msr,$(HST_BUILD)/msr-verilator,--assert $(VERILATOR_UNOPTIMIZED)) \
		+seed=$(SEED) +out=$(HST_BUILD)/msr-verilator-run
	$(MSR_BUS_CHECK) $(HST_BUILD)/msr-verilator-run/msr.log
