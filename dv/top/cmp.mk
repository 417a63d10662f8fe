# Top-level stream compression tests

TOP_CMP_LONG_TAGS := 1048576

# This file is read before top.mk, so the rules are written out rather than made by TOP_TEST_RULES.
# Every test logs the compression unit's inputs and outputs for the model's replay.
TOP_CMP_TESTS := cmp-random cmp-held cmp-anchors cmp-deltas cmp-modes cmp-held-full cmp-stream
TOP_CMP_ARGS_cmp-random := +TIMEOUT=400000
TOP_CMP_ARGS_cmp-held := +TIMEOUT=400000
TOP_CMP_ARGS_cmp-anchors := +TIMEOUT=400000
TOP_CMP_ARGS_cmp-deltas := +TIMEOUT=400000
TOP_CMP_ARGS_cmp-modes := +TIMEOUT=400000
TOP_CMP_ARGS_cmp-held-full := +TIMEOUT=400000
TOP_CMP_ARGS_cmp-stream := +TAGS=65536 +TIMEOUT=400000

.PHONY: test-top-cmp test-top-cmp-stream-long test-top-cmp-stream-long-sim test-top-cmp-stream-long-verilator \
	$(foreach test,$(TOP_CMP_TESTS),test-top-$(test) test-top-$(test)-sim test-top-$(test)-verilator)

test-top-cmp: $(foreach test,$(TOP_CMP_TESTS),test-top-$(test))

$(foreach test,$(TOP_CMP_TESTS),test-top-$(test)): test-top-%: test-top-%-sim test-top-%-verilator

$(foreach test,$(TOP_CMP_TESTS),test-top-$(test)-sim): test-top-%-sim:
	@echo "test-top-$*: simulator, seed $(SEED)"
	$(call TOP_SIM,$*,$*,+TARGET=test-top-$*-sim +CMP_LOG $(TOP_CMP_ARGS_$*))

$(foreach test,$(TOP_CMP_TESTS),test-top-$(test)-verilator): test-top-%-verilator:
	@echo "test-top-$*: Verilator, seed $(SEED)"
	$(call TOP_VERILATE,$*,$*,+TARGET=test-top-$*-verilator +CMP_LOG $(TOP_CMP_ARGS_$*))

# The compressed stream target at 2^20 tags, kept out of the test list for its run time
test-top-cmp-stream-long: test-top-cmp-stream-long-sim test-top-cmp-stream-long-verilator

test-top-cmp-stream-long-sim:
	@echo "test-top-cmp-stream-long: simulator, seed $(SEED), $(TOP_CMP_LONG_TAGS) tags"
	$(call TOP_SIM,cmp-stream,cmp-stream-long,+TARGET=test-top-cmp-stream-long-sim +CMP_LOG \
		+TAGS=$(TOP_CMP_LONG_TAGS) +TIMEOUT=4000000)

test-top-cmp-stream-long-verilator:
	@echo "test-top-cmp-stream-long: Verilator, seed $(SEED), $(TOP_CMP_LONG_TAGS) tags"
	$(call TOP_VERILATE,cmp-stream,cmp-stream-long,+TARGET=test-top-cmp-stream-long-verilator +CMP_LOG \
		+TAGS=$(TOP_CMP_LONG_TAGS) +TIMEOUT=4000000)
