# Top-level smoke test

TOP_SMOKE_TB := dv/unit/top/tb_hl_tdc_smoke.f
TOP_SMOKE_BUILD := $(BUILD)/test/top-smoke

.PHONY: test-top-smoke test-top-smoke-simulator test-top-smoke-sim test-top-smoke-narrow test-top-smoke-random-start \
	test-top-smoke-verilator

test-top-smoke: test-top-smoke-simulator test-top-smoke-verilator

# The simulator half, a row of its own in the test list, with the two-channel build of the Verilator half
test-top-smoke-simulator: test-top-smoke-sim test-top-smoke-narrow test-top-smoke-random-start

test-top-smoke-sim:
	@echo "test-top-smoke: simulator, 16 channels, seed $(SEED)"
	$(call SIM_RUN,$(TOP_SMOKE_TB),tb_hl_tdc_smoke,$(SEED))

test-top-smoke-narrow:
	@echo "test-top-smoke: simulator, 2 channels, seed $(SEED)"
	$(call SIM_RUN,$(TOP_SMOKE_TB),tb_hl_tdc_smoke,$(SEED),-G CHANNELS=2)

test-top-smoke-random-start:
	@echo "test-top-smoke: simulator, random start state, seed $(SEED)"
	$(call SIM_RUN,$(TOP_SMOKE_TB),tb_hl_tdc_smoke,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_tdc))

# Build the two-channel layout size, to keep the C++ build short
test-top-smoke-verilator:
	@echo "test-top-smoke: Verilator, 2 channels, seed $(SEED)"
	mkdir -p $(TOP_SMOKE_BUILD)
	$(call VERILATOR_RUN,$(TOP_SMOKE_TB),tb_hl_tdc_smoke,$(TOP_SMOKE_BUILD)/verilator,-GCHANNELS=2 \
		$(call VERILATOR_TOP_OPTIONS,tb_hl_tdc_smoke))
