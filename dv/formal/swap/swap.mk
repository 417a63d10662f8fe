# Table swap proof (unbounded, by PDR) and its cover task

SWAP_SBY := dv/formal/swap/swap.sby
SWAP_PREFIX := $(BUILD)/formal/swap

.PHONY: formal-swap

formal-swap:
	@echo "formal-swap: SymbiYosys on $(SWAP_SBY), unbounded proof and covers to depth 120"
	rm -rf $(SWAP_PREFIX)_prove $(SWAP_PREFIX)_cover
	mkdir -p $(dir $(SWAP_PREFIX))
	TMPDIR=/tmp sby -f --prefix $(SWAP_PREFIX) $(SWAP_SBY) \
		|| { echo "formal-swap: FAIL"; exit 1; }
	@grep -q '^PASS' $(SWAP_PREFIX)_prove/status || { echo "formal-swap: FAIL, proof not passed"; exit 1; }
	@grep -q '^PASS' $(SWAP_PREFIX)_cover/status || { echo "formal-swap: FAIL, a cover was not reached"; exit 1; }
	@echo "formal-swap: PASS"
