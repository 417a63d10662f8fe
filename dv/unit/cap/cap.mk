# Capture unit test

CAP_TB := dv/unit/cap/tb_hl_cap.f
CAP_BUILD := $(BUILD)/test/cap
CAP_STIMULUS := $(CAP_BUILD)/stimulus
# The halves are rows of their own in the test list and can run side by side, so the Verilator half
# writes its stimulus to a folder of its own
CAP_VERILATOR_STIMULUS := $(CAP_BUILD)/stimulus-verilator
CAP_RANDOM_RUNS ?= 4
CAP_COMPARE = python3 dv/unit/cap/compare_cap.py $(CAP_STIMULUS)/runs.lst
CAP_VERILATOR_COMPARE = python3 dv/unit/cap/compare_cap.py $(CAP_VERILATOR_STIMULUS)/runs.lst

.PHONY: test-cap test-cap-sim test-cap-verilator cap-stimulus cap-stimulus-verilator

test-cap: test-cap-sim test-cap-verilator

cap-stimulus:
	@echo "test-cap: stimulus, seed $(SEED)"
	python3 dv/unit/cap/gen_cap.py --out $(CAP_STIMULUS) --seed $(SEED) --random $(CAP_RANDOM_RUNS)

cap-stimulus-verilator:
	@echo "test-cap: stimulus for Verilator, seed $(SEED)"
	python3 dv/unit/cap/gen_cap.py --out $(CAP_VERILATOR_STIMULUS) --seed $(SEED) --random $(CAP_RANDOM_RUNS)

# Event files are removed first so that a stale file can never pass
test-cap-sim: cap-stimulus
	@echo "test-cap: simulator, seed $(SEED)"
	rm -rf $(CAP_BUILD)/sim && mkdir -p $(CAP_BUILD)/sim
	$(call SIM_RUN,$(CAP_TB),tb_hl_cap,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_cap) \
		+runs=$(CAP_STIMULUS)/runs.lst +events=$(CAP_BUILD)/sim) \
		|| { echo "test-cap: simulator failed"; echo FAIL; exit 1; }
	$(CAP_COMPARE) $(CAP_BUILD)/sim

# The run list and event folder are plusargs of the built model
test-cap-verilator: cap-stimulus-verilator
	@echo "test-cap: Verilator, seed $(SEED)"
	rm -rf $(CAP_BUILD)/verilator-events && mkdir -p $(CAP_BUILD)/verilator-events
	$(call VERILATOR_RUN,$(CAP_TB),tb_hl_cap,$(CAP_BUILD)/verilator,--assert) \
		+runs=$(CAP_VERILATOR_STIMULUS)/runs.lst +events=$(CAP_BUILD)/verilator-events \
		|| { echo "test-cap: Verilator run failed"; echo FAIL; exit 1; }
	$(CAP_VERILATOR_COMPARE) $(CAP_BUILD)/verilator-events
