# Live-value table proof, unbounded by PDR, with and without the lookahead

LIVE_SBY := dv/formal/live/live.sby
LIVE_PREFIX := $(BUILD)/formal/live

.PHONY: formal-live

formal-live:
	@echo "formal-live: SymbiYosys on $(LIVE_SBY), unbounded proofs with and without the lookahead"
	rm -rf $(LIVE_PREFIX)_lookahead $(LIVE_PREFIX)_direct
	mkdir -p $(dir $(LIVE_PREFIX))
	TMPDIR=/tmp sby -f --prefix $(LIVE_PREFIX) $(LIVE_SBY) \
		|| { echo "formal-live: FAIL"; exit 1; }
	@grep -q '^PASS' $(LIVE_PREFIX)_lookahead/status || { echo "formal-live: FAIL, lookahead proof not passed"; exit 1; }
	@grep -q '^PASS' $(LIVE_PREFIX)_direct/status || { echo "formal-live: FAIL, direct proof not passed"; exit 1; }
	@echo "formal-live: PASS"
