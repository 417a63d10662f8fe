# Event buffer head proof, unbounded by PDR at three depths

HEAD_SBY := dv/formal/head/head.sby
HEAD_PREFIX := $(BUILD)/formal/head

.PHONY: formal-head

formal-head:
	@echo "formal-head: SymbiYosys on $(HEAD_SBY), unbounded proofs at depths 3, 8 and 16"
	rm -rf $(HEAD_PREFIX)_depth3 $(HEAD_PREFIX)_depth8 $(HEAD_PREFIX)_depth16
	mkdir -p $(dir $(HEAD_PREFIX))
	TMPDIR=/tmp sby -f --prefix $(HEAD_PREFIX) $(HEAD_SBY) \
		|| { echo "formal-head: FAIL"; exit 1; }
	@for task in depth3 depth8 depth16; do \
		grep -q '^PASS' $(HEAD_PREFIX)_$$task/status || { echo "formal-head: FAIL, $$task not passed"; exit 1; }; \
	done
	@echo "formal-head: PASS"
