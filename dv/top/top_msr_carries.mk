# Measurement carries and result bounds

.PHONY: test-top-msr-carries test-top-msr-carries-sim test-top-msr-carries-verilator

$(eval $(call TOP_TEST_RULES,msr-carries,+TIMEOUT=700000))
