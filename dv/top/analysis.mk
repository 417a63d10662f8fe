# Top-level analysis tests

TOP_ANALYSIS_LONG_TAGS := 1048576
TOP_NO_HST_BUILD := $(BUILD)/test/top-no-hst
TOP_NO_HST_TB := $(TOP_NO_HST_BUILD)/tb_hl_tdc_no_hst.f

.PHONY: test-top-analysis-all test-top-no-hst test-top-no-hst-sim test-top-no-hst-verilator \
	test-top-stream-long test-top-stream-long-sim test-top-stream-long-verilator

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

# The full stream target of the requirements, with the analysis load and every bin read back, kept out of the
# test list for its run time
test-top-stream-long: test-top-stream-long-sim test-top-stream-long-verilator

test-top-stream-long-sim:
	@echo "test-top-stream-long: simulator, seed $(SEED), $(TOP_ANALYSIS_LONG_TAGS) tags"
	$(call TOP_SIM,stream-analysis,stream-analysis-long,+TARGET=test-top-stream-long-sim \
		+TAGS=$(TOP_ANALYSIS_LONG_TAGS) +STREAM_BINS=16384 +TIMEOUT=8000000)

test-top-stream-long-verilator:
	@echo "test-top-stream-long: Verilator, seed $(SEED), $(TOP_ANALYSIS_LONG_TAGS) tags"
	$(call TOP_VERILATE,stream-analysis,stream-analysis-long,+TARGET=test-top-stream-long-verilator \
		+TAGS=$(TOP_ANALYSIS_LONG_TAGS) +STREAM_BINS=16384 +TIMEOUT=8000000)

# The build without the histogram unit: its ranges answer SLVERR, BUILD_ID bit 10 is clear and the stream runs on
.PHONY: no-hst-files

test-top-no-hst: test-top-no-hst-sim test-top-no-hst-verilator

# The top-level file list without the histogram checkers
no-hst-files:
	$(call TOP_UNIT_LIST,$(TOP_NO_HST_TB),rtl/hl_tdc_no_hst.f,hl_hst_,hl_hst)

test-top-no-hst-sim: no-hst-files
	@echo "test-top-no-hst: simulator, 16 channels, HAS_HST = 0, seed $(SEED)"
	rm -rf $(TOP_NO_HST_BUILD)/sim-$(SEED) && mkdir -p $(TOP_NO_HST_BUILD)/sim-$(SEED)
	$(call SIM_RUN,$(TOP_NO_HST_TB),tb_hl_tdc,$(SEED),-G HAS_HST=0 +TEST=no-hst +SEED=$(SEED) \
		+OUT=$(TOP_NO_HST_BUILD)/sim-$(SEED) +TARGET=test-top-no-hst-sim $(call SIM_TWO_STATE,$(SEED),hl_tdc))
	python3 dv/top/check_top.py --simulator simulator $(TOP_NO_HST_BUILD)/sim-$(SEED)

# The two-channel Verilator build of this list, a file target like the sixteen-channel one, so that
# make check can build it beside that one. Its rule is in top.mk, which is read after this file.
TOP_NO_HST_VERILATOR := $(TOP_NO_HST_BUILD)/verilator
TOP_NO_HST_VERILATOR_BIN := $(TOP_NO_HST_VERILATOR)/tb_hl_tdc

.PHONY: build-top-verilator-no-hst

build-top-verilator-no-hst: $(TOP_NO_HST_VERILATOR_BIN)

test-top-no-hst-verilator: no-hst-files $(TOP_NO_HST_VERILATOR_BIN)
	@echo "test-top-no-hst: Verilator, 2 channels, HAS_HST = 0, seed $(SEED)"
	rm -rf $(TOP_NO_HST_BUILD)/verilator-$(SEED) && mkdir -p $(TOP_NO_HST_BUILD)/verilator-$(SEED)
	$(call VERILATOR_EXEC,$(TOP_NO_HST_VERILATOR),tb_hl_tdc) \
		+TEST=no-hst +SEED=$(SEED) +verilator+error+limit+1000 +OUT=$(TOP_NO_HST_BUILD)/verilator-$(SEED) \
		+TARGET=test-top-no-hst-verilator 2>&1 | tee $(TOP_NO_HST_BUILD)/verilator-$(SEED)/output.txt
	$(call VERILATOR_NO_ERRORS,$(TOP_NO_HST_BUILD)/verilator-$(SEED)/output.txt)
	python3 dv/top/check_top.py --channels 2 --simulator Verilator $(TOP_NO_HST_BUILD)/verilator-$(SEED)
