# Measurement accumulator unit test
#
# The accumulator is driven alone, one result per clock, so the three runs of
# 2^24 results (about 50 M clocks) take seconds rather than the hours of the
# sixteen-channel top.

MSR_ACC_TB := dv/unit/msr_acc/tb_hl_msr_acc.f
MSR_ACC_BUILD := $(BUILD)/test/msr_acc
MSR_ACC_SEEDS := 1 2

.PHONY: test-msr-acc test-msr-acc-simulator lint-msr-acc test-msr-acc-sim test-msr-acc-verilator

test-msr-acc: test-msr-acc-simulator test-msr-acc-verilator

# The lint and the simulator half, a row of their own in the test list
test-msr-acc-simulator: lint-msr-acc test-msr-acc-sim

lint-msr-acc:
	@echo "test-msr-acc: lint of hl_msr_acc"
	verilator --lint-only -Wall --top-module hl_msr_acc rtl/lint_waivers.vlt -Irtl/include rtl/hl_msr_square.v rtl/hl_msr_acc.v
	slang -q --top hl_msr_acc -Wextra -Werror -Irtl/include rtl/hl_msr_square.v rtl/hl_msr_acc.v

# Start the accumulator from random register contents on every seed
test-msr-acc-sim:
	@for seed in $(MSR_ACC_SEEDS); do \
	  echo "test-msr-acc: simulator, seed $$seed, random start state"; \
	  $(call SIM_RUN,$(MSR_ACC_TB),tb_hl_msr_acc,$$seed,+seed=$$seed $(call SIM_TWO_STATE,$$seed,hl_msr_acc)) || exit 1; \
	done

test-msr-acc-verilator:
	@echo "test-msr-acc: Verilator, seed $(SEED)"
	mkdir -p $(MSR_ACC_BUILD)
	$(call VERILATOR_RUN,$(MSR_ACC_TB),tb_hl_msr_acc,$(MSR_ACC_BUILD)/verilator,--assert) +seed=$(SEED)
