# Top-level checker against planted faults

TOP_FAULTS_BUILD := $(BUILD)/test/top-faults

.PHONY: test-top-check-faults

# The corners run has overflow records, a tagless report and a rollover marker to plant faults among
test-top-check-faults: test-top-corners-sim
	@echo "test-top-check-faults: faults planted in the corners run, seed $(SEED)"
	mkdir -p $(TOP_FAULTS_BUILD)
	python3 dv/top/planted_faults.py $(TOP_LEVEL_BUILD)/corners-sim-$(SEED) $(TOP_FAULTS_BUILD)
