# Top-level error, reset and stop tests

TOP_ERRORS_TESTS := errors-reg errors-dma errors-cal errors-analysis errors-wander

.PHONY: test-top-errors $(foreach test,$(TOP_ERRORS_TESTS),test-top-$(test) test-top-$(test)-sim \
	test-top-$(test)-verilator)

test-top-errors: $(foreach test,$(TOP_ERRORS_TESTS),test-top-$(test))

$(eval $(call TOP_TEST_RULES,errors-reg,+TIMEOUT=300000))
$(eval $(call TOP_TEST_RULES,errors-dma,+TIMEOUT=300000))
$(eval $(call TOP_TEST_RULES,errors-cal,+TIMEOUT=400000))
$(eval $(call TOP_TEST_RULES,errors-analysis,+TIMEOUT=300000))
$(eval $(call TOP_TEST_RULES,errors-wander,+TIMEOUT=400000))
