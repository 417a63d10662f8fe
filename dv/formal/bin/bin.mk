# Histogram bin proof, unbounded by k-induction

BIN_SBY := dv/formal/bin/bin.sby
BIN_BUILD := $(BUILD)/formal/bin

.PHONY: formal-bin

formal-bin:
	@echo "formal-bin: SymbiYosys on $(BIN_SBY), unbounded proof"
	rm -rf $(BIN_BUILD)
	mkdir -p $(dir $(BIN_BUILD))
	TMPDIR=/tmp sby -f $(BIN_SBY) -d $(BIN_BUILD)
	@grep -q '^PASS' $(BIN_BUILD)/status || { echo "formal-bin: FAIL, proof not passed"; exit 1; }
	@echo "formal-bin: PASS"
