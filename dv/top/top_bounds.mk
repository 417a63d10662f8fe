# Top-level bound tests

# Every stop channel of a bank at the capture limit, with its start channel idle and then busy
$(eval $(call TOP_TEST_RULES,hst-bounds,+TIMEOUT=400000))
