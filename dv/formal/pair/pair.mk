# Histogram pairing buffer bound proof

PAIR_SBY := dv/formal/pair/pair.sby
PAIR_BUILD := $(BUILD)/formal/pair

.PHONY: formal-pair

formal-pair:
	@echo "formal-pair: SymbiYosys on $(PAIR_SBY)"
	rm -rf $(PAIR_BUILD)
	mkdir -p $(dir $(PAIR_BUILD))
	TMPDIR=/tmp sby -f $(PAIR_SBY) -d $(PAIR_BUILD)
	@grep -q '^PASS' $(PAIR_BUILD)/status || { echo "formal-pair: FAIL, proof not passed"; exit 1; }
	@echo "formal-pair: PASS"
