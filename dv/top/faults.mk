# Top-level checker against planted faults

TOP_FAULTS_BUILD := $(BUILD)/test/top-faults

.PHONY: test-top-check-faults

# The corners run has overflow records, a tagless report and a rollover marker to plant faults among.
# The corners run of the test list is taken when it passed after the last change to the sources, so the
# list runs it once.
TOP_FAULTS_CORNERS = $(TOP_LEVEL_BUILD)/corners-sim-$(SEED)

test-top-check-faults:
	@if [ -f $(TOP_FAULTS_CORNERS)/passed ] && \
	    [ -z "$$(find Makefile tools rtl dv -type f -newer $(TOP_FAULTS_CORNERS)/passed -print -quit)" ]; then \
	  echo "test-top-check-faults: the corners run passed on the current sources and is used"; \
	else \
	  $(MAKE) --no-print-directory test-top-corners-sim; \
	fi
	@echo "test-top-check-faults: faults planted in the corners run, seed $(SEED)"
	mkdir -p $(TOP_FAULTS_BUILD)
	python3 dv/top/planted_faults.py $(TOP_LEVEL_BUILD)/corners-sim-$(SEED) $(TOP_FAULTS_BUILD)
