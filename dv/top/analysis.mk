# Top-level analysis tests

TOP_ANALYSIS_LONG_TAGS := 1048576
TOP_NO_HST_TB := dv/unit/hst/tb_hl_tdc_no_hst.f
TOP_NO_HST_BUILD := $(BUILD)/test/top-no-hst

.PHONY: test-top-analysis-all test-top-no-hst test-top-no-hst-sim test-top-no-hst-verilator \
	test-top-stream-analysis-long test-top-stream-analysis-long-sim test-top-stream-analysis-long-verilator

test-top-analysis-all: test-top-analysis test-top-histogram test-top-stream-analysis test-top-no-hst

# This file is read before top.mk, so the rules are written out rather than made by TOP_TEST_RULES
TOP_ANALYSIS_TESTS := analysis histogram stream-analysis
TOP_ANALYSIS_ARGS_analysis := +TIMEOUT=1500000
TOP_ANALYSIS_ARGS_histogram := +HISTOGRAM_CLOCKS=20000 +TIMEOUT=1500000
TOP_ANALYSIS_ARGS_stream-analysis := +TAGS=65536 +TIMEOUT=1000000

.PHONY: $(foreach test,$(TOP_ANALYSIS_TESTS),test-top-$(test) test-top-$(test)-sim test-top-$(test)-verilator)

$(foreach test,$(TOP_ANALYSIS_TESTS),test-top-$(test)): test-top-%: test-top-%-sim test-top-%-verilator

$(foreach test,$(TOP_ANALYSIS_TESTS),test-top-$(test)-sim): test-top-%-sim:
	@echo "test-top-$*: simulator, seed $(SEED)"
	$(call TOP_SIM,$*,$*,+TARGET=test-top-$*-sim $(TOP_ANALYSIS_ARGS_$*))

$(foreach test,$(TOP_ANALYSIS_TESTS),test-top-$(test)-verilator): test-top-%-verilator:
	@echo "test-top-$*: Verilator, seed $(SEED)"
	$(call TOP_VERILATE,$*,$*,+TARGET=test-top-$*-verilator $(TOP_ANALYSIS_ARGS_$*))

# The full stream target with the analysis load, kept out of the test list for its run time
test-top-stream-analysis-long: test-top-stream-analysis-long-sim test-top-stream-analysis-long-verilator

test-top-stream-analysis-long-sim:
	@echo "test-top-stream-analysis-long: simulator, seed $(SEED), $(TOP_ANALYSIS_LONG_TAGS) tags"
	$(call TOP_SIM,stream-analysis,stream-analysis-long,+TARGET=test-top-stream-analysis-long-sim \
		+TAGS=$(TOP_ANALYSIS_LONG_TAGS) +TIMEOUT=6000000)

test-top-stream-analysis-long-verilator:
	@echo "test-top-stream-analysis-long: Verilator, seed $(SEED), $(TOP_ANALYSIS_LONG_TAGS) tags"
	$(call TOP_VERILATE,stream-analysis,stream-analysis-long,+TARGET=test-top-stream-analysis-long-verilator \
		+TAGS=$(TOP_ANALYSIS_LONG_TAGS) +TIMEOUT=6000000)

# The build without the histogram unit: its ranges answer SLVERR and BUILD_ID bit 10 is clear
test-top-no-hst: test-top-no-hst-sim test-top-no-hst-verilator

test-top-no-hst-sim:
	@echo "test-top-no-hst: simulator, 16 channels, HAS_HST = 0, seed $(SEED)"
	$(call SIM_RUN,$(TOP_NO_HST_TB),tb_hl_tdc_no_hst,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_tdc) +seed=$(SEED))

test-top-no-hst-verilator:
	@echo "test-top-no-hst: Verilator, 2 channels, HAS_HST = 0, seed $(SEED)"
	mkdir -p $(TOP_NO_HST_BUILD)
	$(call VERILATOR_RUN,$(TOP_NO_HST_TB),tb_hl_tdc_no_hst,$(TOP_NO_HST_BUILD)/verilator,--assert -GCHANNELS=2) \
		+seed=$(SEED)
