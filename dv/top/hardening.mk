# Top-level tests of the table soft reset, calibration starts during a clear, host swaps during a write phase,
# close tags, counter load, load guard and histogram close

# This file is read before top.mk, so the rules are written out rather than made by TOP_TEST_RULES
HARDENING_CAL_TESTS := table-reset cal-reset-write cal-clear cal-write-swaps
HARDENING_TOP_TESTS := load-back hst-close load-guard
HARDENING_TESTS := $(HARDENING_CAL_TESTS) $(HARDENING_TOP_TESTS) offset-close

HARDENING_NAME_table-reset := table_reset
HARDENING_NAME_cal-reset-write := cal_reset_write
HARDENING_NAME_cal-clear := cal_clear
HARDENING_NAME_cal-write-swaps := cal_write_swaps
HARDENING_NAME_load-back := load_back
HARDENING_NAME_hst-close := hst_close
HARDENING_NAME_load-guard := load_guard
HARDENING_ARGS_table-reset := +TIMEOUT=400000
HARDENING_ARGS_cal-reset-write := +TIMEOUT=600000
HARDENING_ARGS_cal-clear := +TIMEOUT=400000
HARDENING_ARGS_cal-write-swaps := +TIMEOUT=400000
HARDENING_ARGS_load-back := +TIMEOUT=200000
HARDENING_ARGS_hst-close := +TIMEOUT=300000
HARDENING_ARGS_load-guard := +TIMEOUT=400000
HARDENING_OFFSET_ARGS := +SCALE=-1 +K=14 +M=10 +INTERVALS=2000 +TIMEOUT=400000

.PHONY: test-top-hardening $(foreach test,$(HARDENING_TESTS),test-top-$(test) test-top-$(test)-sim test-top-$(test)-verilator)

test-top-hardening: $(foreach test,$(HARDENING_TESTS),test-top-$(test))

$(foreach test,$(HARDENING_TESTS),test-top-$(test)): test-top-%: test-top-%-sim test-top-%-verilator

# Table tests, checked with the tables the host and the calibration unit write
$(foreach test,$(HARDENING_CAL_TESTS),test-top-$(test)-sim): test-top-%-sim:
	@echo "test-top-$*: simulator, seed $(SEED)"
	$(call CAL_TOP_SIM,$(HARDENING_NAME_$*),$*,+TARGET=test-top-$*-sim $(HARDENING_ARGS_$*))

$(foreach test,$(HARDENING_CAL_TESTS),test-top-$(test)-verilator): test-top-%-verilator:
	@echo "test-top-$*: Verilator, seed $(SEED)"
	$(call CAL_TOP_VERILATE,$(HARDENING_NAME_$*),$*,+TARGET=test-top-$*-verilator $(HARDENING_ARGS_$*))

# Counter load and histogram tests, checked by the top-level checker and its analysis checks
$(foreach test,$(HARDENING_TOP_TESTS),test-top-$(test)-sim): test-top-%-sim:
	@echo "test-top-$*: simulator, seed $(SEED)"
	$(call TOP_SIM,$(HARDENING_NAME_$*),$*,+TARGET=test-top-$*-sim $(HARDENING_ARGS_$*))

$(foreach test,$(HARDENING_TOP_TESTS),test-top-$(test)-verilator): test-top-%-verilator:
	@echo "test-top-$*: Verilator, seed $(SEED)"
	$(call TOP_VERILATE,$(HARDENING_NAME_$*),$*,+TARGET=test-top-$*-verilator $(HARDENING_ARGS_$*))

# Offset runs on a fast source and the interval accuracy after them, on the two-channel build
test-top-offset-close-sim:
	@echo "test-top-offset-close: simulator, seed $(SEED), two channels"
	$(call CAL_TWO_SIM,offset_close,offset-close,+TARGET=test-top-offset-close-sim $(HARDENING_OFFSET_ARGS))

test-top-offset-close-verilator:
	@echo "test-top-offset-close: Verilator, seed $(SEED), two channels"
	mkdir -p $(CAL_TOP_BUILD)/offset-close-verilator-$(SEED)
	$(call VERILATOR_EXEC,$(TOP_TWO_VERILATOR),tb_hl_tdc) +TEST=offset_close +SEED=$(SEED) \
		+verilator+error+limit+1000 +OUT=$(CAL_TOP_BUILD)/offset-close-verilator-$(SEED) \
		+TARGET=test-top-offset-close-verilator $(HARDENING_OFFSET_ARGS) \
		2>&1 | tee $(CAL_TOP_BUILD)/offset-close-verilator-$(SEED)/output.txt
	$(call VERILATOR_NO_ERRORS,$(CAL_TOP_BUILD)/offset-close-verilator-$(SEED)/output.txt)
	python3 dv/top/check_cal.py --channels 2 --simulator Verilator $(CAL_TOP_BUILD)/offset-close-verilator-$(SEED)
