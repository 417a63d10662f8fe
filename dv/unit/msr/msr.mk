# Measurement unit test

MSR_TB := dv/unit/msr/tb_hl_msr.f
MSR_BUILD := $(BUILD)/test/msr
MSR_SEEDS := 1 2

.PHONY: test-msr test-msr-simulator lint-msr test-msr-sim test-msr-verilator

test-msr: test-msr-simulator test-msr-verilator

# The lint and the simulator half, a row of their own in the test list
test-msr-simulator: lint-msr test-msr-sim

lint-msr:
	@echo "test-msr: lint of hl_msr"
	verilator --lint-only -Wall --top-module hl_msr rtl/lint_waivers.vlt -Irtl/include -f rtl/hl_msr.f
	slang -q --top hl_msr -Wextra -Werror -Irtl/include -f rtl/hl_msr.f

# Seed 2 puts the time base just below the wrap of the time format
test-msr-sim:
	@for seed in $(MSR_SEEDS); do \
	  echo "test-msr: simulator, seed $$seed, random start state"; \
	  $(call SIM_RUN,$(MSR_TB),tb_hl_msr,$$seed,+seed=$$seed $(call SIM_TWO_STATE,$$seed,hl_msr)) || exit 1; \
	done

test-msr-verilator:
	@echo "test-msr: Verilator, seed $(SEED)"
	mkdir -p $(MSR_BUILD)
	$(call VERILATOR_RUN,$(MSR_TB),tb_hl_msr,$(MSR_BUILD)/verilator,--assert) +seed=$(SEED)
