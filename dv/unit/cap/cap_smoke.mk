# Capture smoke test

CAP_SMOKE_TB := dv/unit/cap/tb_hl_cap_smoke.f
CAP_SMOKE_BUILD := $(BUILD)/test/cap_smoke

.PHONY: test-cap-smoke test-cap-smoke-sim test-cap-smoke-verilator

test-cap-smoke: test-cap-smoke-sim test-cap-smoke-verilator

test-cap-smoke-sim:
	@echo "test-cap-smoke: simulator, seed $(SEED)"
	$(call SIM_RUN,$(CAP_SMOKE_TB),tb_hl_cap_smoke,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_cap))

test-cap-smoke-verilator:
	@echo "test-cap-smoke: Verilator, seed $(SEED)"
	mkdir -p $(CAP_SMOKE_BUILD)
	$(call VERILATOR_RUN,$(CAP_SMOKE_TB),tb_hl_cap_smoke,$(CAP_SMOKE_BUILD)/verilator,--assert)

# Output order proof
.PHONY: formal-cap

formal-cap:
	@echo "formal-cap: capture output order proof"
	mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/cap dv/formal/cap/cap.sby
