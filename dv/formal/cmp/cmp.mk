# Compression encoder proof, bounded, and its cover task

CMP_SBY := dv/formal/cmp/cmp.sby
CMP_PREFIX := $(BUILD)/formal/cmp

.PHONY: formal-cmp

formal-cmp:
	@echo "formal-cmp: SymbiYosys on $(CMP_SBY), proof and covers to depth 8"
	rm -rf $(CMP_PREFIX)_prove $(CMP_PREFIX)_cover $(CMP_PREFIX)_bmc
	mkdir -p $(dir $(CMP_PREFIX))
	TMPDIR=/tmp sby -f --prefix $(CMP_PREFIX) $(CMP_SBY) \
		|| { echo "formal-cmp: FAIL"; exit 1; }
	@grep -q '^PASS' $(CMP_PREFIX)_prove/status || { echo "formal-cmp: FAIL, proof not passed"; exit 1; }
	@grep -q '^PASS' $(CMP_PREFIX)_cover/status || { echo "formal-cmp: FAIL, a cover was not reached"; exit 1; }
	@echo "formal-cmp: PASS"
