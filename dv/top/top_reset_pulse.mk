# rst_n pulses of one, two and more clocks in mid-traffic

.PHONY: test-top-reset-pulse test-top-reset-pulse-sim test-top-reset-pulse-verilator

$(eval $(call TOP_TEST_RULES,reset-pulse,+TIMEOUT=400000))
