# Proof that the window_near clears in hl_msr_order were dead logic

# Last version of hl_msr_order.v that cleared window_near on every close
NEAR_GOLD_COMMIT := 1707db75035d41ffe77c06b138d70452afa6ccc9
NEAR_WORK := $(BUILD)/formal/msr_near

.PHONY: formal-msr-near

formal-msr-near:
	@echo "formal-msr-near: hl_msr_order of $(NEAR_GOLD_COMMIT) against rtl/hl_msr_order.v"
	rm -rf $(NEAR_WORK) && mkdir -p $(NEAR_WORK)
	git show $(NEAR_GOLD_COMMIT):rtl/hl_msr_order.v > $(NEAR_WORK)/gold.v
	NEAR_WORK=$(NEAR_WORK) NEAR_INCLUDE=rtl/include NEAR_GATE=rtl/hl_msr_order.v TMPDIR=/tmp \
		yosys -q -l $(NEAR_WORK)/near.log -c dv/formal/msr_near/near.tcl \
		|| { echo "formal-msr-near: FAIL, see $(NEAR_WORK)/near.log"; exit 1; }
	@grep -q 'Equivalence successfully proven' $(NEAR_WORK)/near.log \
		|| { echo "formal-msr-near: FAIL, no proof in the log"; exit 1; }
	@grep 'are proven and' $(NEAR_WORK)/near.log
	@echo "formal-msr-near: PASS"
