# Calibration unit test

CDT_TB := dv/unit/cdt/tb_hl_cdt.f
CDT_BUILD := $(BUILD)/test/cdt
CDT_SEEDS := 1 2
CDT_CHECK := python3 dv/unit/cdt/check_cdt.py

.PHONY: test-cdt test-cdt-simulator test-cdt-sim test-cdt-random-start test-cdt-verilator test-cdt-long

test-cdt: test-cdt-simulator test-cdt-verilator

# The simulator half, a row of its own in the test list so that it runs beside the Verilator half
test-cdt-simulator: test-cdt-sim test-cdt-random-start

test-cdt-sim:
	@mkdir -p $(CDT_BUILD)
	@for seed in $(CDT_SEEDS); do \
	  echo "test-cdt: simulator, seed $$seed"; \
	  $(call SIM_RUN,$(CDT_TB),tb_hl_cdt,$$seed,+SEED=$$seed +LOG=$(CDT_BUILD)/sim-$$seed.log) || exit 1; \
	  $(CDT_CHECK) $(CDT_BUILD)/sim-$$seed.log || exit 1; \
	done

# Start the unit from random register contents, so nothing relies on an initial value
test-cdt-random-start:
	@mkdir -p $(CDT_BUILD)
	@echo "test-cdt: simulator, hl_cdt from a random start, seed $(SEED)"
	$(call SIM_RUN,$(CDT_TB),tb_hl_cdt,$(SEED),+SEED=$(SEED) +LOG=$(CDT_BUILD)/random-start.log \
	  $(call SIM_TWO_STATE,$(SEED),hl_cdt))
	$(CDT_CHECK) $(CDT_BUILD)/random-start.log

# The Verilator run adds the K = 24 run, 16.8 million clocks with hits on every line
test-cdt-verilator:
	@echo "test-cdt: Verilator, seed $(SEED), with the K = 24 run"
	mkdir -p $(CDT_BUILD)
	$(call VERILATOR_RUN,$(CDT_TB),tb_hl_cdt,$(CDT_BUILD)/verilator,--assert) +SEED=$(SEED) +LONG \
	  +TIMEOUT=40000000 +LOG=$(CDT_BUILD)/verilator.log
	$(CDT_CHECK) $(CDT_BUILD)/verilator.log

# The K = 24 run under the simulator as well
test-cdt-long:
	@mkdir -p $(CDT_BUILD)
	@echo "test-cdt-long: simulator, seed $(SEED), with the K = 24 run"
	$(call SIM_RUN,$(CDT_TB),tb_hl_cdt,$(SEED),+SEED=$(SEED) +LONG +TIMEOUT=40000000 +LOG=$(CDT_BUILD)/long.log)
	$(CDT_CHECK) $(CDT_BUILD)/long.log
