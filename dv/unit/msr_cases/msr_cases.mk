# Measurement corner cases

MSR_CASES_TB := dv/unit/msr_cases/tb_hl_msr_cases.f
MSR_CASES_BUILD := $(BUILD)/test/msr_cases
MSR_CASES_CHECK = python3 dv/unit/hst/check_msr.py
MSR_CASES_SEEDS := 1 2

.PHONY: test-msr-cases test-msr-cases-sim test-msr-cases-verilator

test-msr-cases: test-msr-cases-sim test-msr-cases-verilator

# The log is removed first so that a stale one can never pass
test-msr-cases-sim:
	@for seed in $(MSR_CASES_SEEDS); do \
	  echo "test-msr-cases: simulator, seed $$seed, random start state"; \
	  rm -rf $(MSR_CASES_BUILD)/sim-$$seed && mkdir -p $(MSR_CASES_BUILD)/sim-$$seed || exit 1; \
	  $(call SIM_RUN,$(MSR_CASES_TB),tb_hl_msr_cases,$$seed,$(call SIM_TWO_STATE,$$seed,hl_msr) \
	    +seed=$$seed +out=$(MSR_CASES_BUILD)/sim-$$seed) || exit 1; \
	  $(MSR_CASES_CHECK) $(MSR_CASES_BUILD)/sim-$$seed/msr.log || exit 1; \
	done

test-msr-cases-verilator:
	@echo "test-msr-cases: Verilator, seed $(SEED)"
	rm -rf $(MSR_CASES_BUILD)/verilator-run && mkdir -p $(MSR_CASES_BUILD)/verilator-run
	$(call VERILATOR_RUN,$(MSR_CASES_TB),tb_hl_msr_cases,$(MSR_CASES_BUILD)/verilator,--assert) \
		+seed=$(SEED) +out=$(MSR_CASES_BUILD)/verilator-run
	$(MSR_CASES_CHECK) $(MSR_CASES_BUILD)/verilator-run/msr.log
