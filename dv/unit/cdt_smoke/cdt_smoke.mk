# Calibration unit smoke test

CDT_SMOKE_TB := dv/unit/cdt_smoke/tb_hl_cdt_smoke.f
CDT_SMOKE_BUILD := $(BUILD)/test/cdt_smoke
CDT_SMOKE_SEEDS := 1 2

.PHONY: test-cdt-smoke test-cdt-smoke-simulator test-cdt-smoke-sim test-cdt-smoke-random-start \
	test-cdt-smoke-verilator

test-cdt-smoke: test-cdt-smoke-simulator test-cdt-smoke-verilator

# The simulator half, a row of its own in the test list so that it runs beside the Verilator half
test-cdt-smoke-simulator: test-cdt-smoke-sim test-cdt-smoke-random-start

test-cdt-smoke-sim:
	@for seed in $(CDT_SMOKE_SEEDS); do \
	  echo "test-cdt-smoke: simulator, seed $$seed"; \
	  $(call SIM_RUN,$(CDT_SMOKE_TB),tb_hl_cdt_smoke,$$seed) || exit 1; \
	done

# Start each calibration module from random register contents
test-cdt-smoke-random-start:
	@for module in hl_cdt hl_cdt_histogram hl_cdt_build hl_cdt_offset; do \
	  echo "test-cdt-smoke: simulator, $$module from a random start, seed $(SEED)"; \
	  $(call SIM_RUN,$(CDT_SMOKE_TB),tb_hl_cdt_smoke,$(SEED),$(call SIM_TWO_STATE,$(SEED),$$module)) || exit 1; \
	done

test-cdt-smoke-verilator:
	@echo "test-cdt-smoke: Verilator, seed $(SEED)"
	mkdir -p $(CDT_SMOKE_BUILD)
	$(call VERILATOR_RUN,$(CDT_SMOKE_TB),tb_hl_cdt_smoke,$(CDT_SMOKE_BUILD)/verilator,--assert)
