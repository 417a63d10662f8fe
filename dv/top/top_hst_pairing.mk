# Top-level histogram pairing test

# Starts and stops at one instant, buffer bursts to the LOST limit and pairs across the wrap, in every bank
$(eval $(call TOP_TEST_RULES,hst-pairing,+TIMEOUT=600000))
