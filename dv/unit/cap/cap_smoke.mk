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

# Output order and key order proofs, unbounded
CAP_SBY := dv/formal/cap/cap.sby
CAP_KEY_SBY := dv/formal/cap/cap_key.sby
CAP_FORMAL_BUILD := $(BUILD)/formal/cap
CAP_KEY_PREFIX := $(BUILD)/formal/cap_key

.PHONY: formal-cap

formal-cap:
	@echo "formal-cap: SymbiYosys on $(CAP_SBY)"
	rm -rf $(CAP_FORMAL_BUILD)
	mkdir -p $(dir $(CAP_FORMAL_BUILD))
	sby -f $(CAP_SBY) -d $(CAP_FORMAL_BUILD)
	@grep -q '^PASS' $(CAP_FORMAL_BUILD)/status || { echo "formal-cap: FAIL, proof not passed"; exit 1; }
	@echo "formal-cap: SymbiYosys on $(CAP_KEY_SBY), unbounded proof and covers to depth 14"
	rm -rf $(CAP_KEY_PREFIX)_prove $(CAP_KEY_PREFIX)_reach
	TMPDIR=/tmp sby -f --prefix $(CAP_KEY_PREFIX) $(CAP_KEY_SBY) || { echo "formal-cap: FAIL"; exit 1; }
	@grep -q '^PASS' $(CAP_KEY_PREFIX)_prove/status || { echo "formal-cap: FAIL, key order not proved"; exit 1; }
	@grep -q '^PASS' $(CAP_KEY_PREFIX)_reach/status || { echo "formal-cap: FAIL, a cover was not reached"; exit 1; }
	@echo "formal-cap: PASS"
