# Merge unit test

MRG_TB := dv/unit/mrg/tb_hl_mrg.f
MRG_BUILD := $(BUILD)/test/mrg

.PHONY: test-mrg test-mrg-sim test-mrg-verilator

test-mrg: test-mrg-sim test-mrg-verilator

# Start the tree from random register values, so reset is tested too
test-mrg-sim:
	@echo "test-mrg: simulator, seed $(SEED)"
	$(call SIM_RUN,$(MRG_TB),tb_hl_mrg,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_mrg) \
		$(call SIM_TWO_STATE,$(SEED),hl_mrg_node) +seed=$(SEED))

test-mrg-verilator:
	@echo "test-mrg: Verilator, seed $(SEED)"
	mkdir -p $(MRG_BUILD)
	$(call VERILATOR_RUN,$(MRG_TB),tb_hl_mrg,$(MRG_BUILD)/verilator,--assert $(VERILATOR_UNOPTIMIZED)) +seed=$(SEED)

# Merge proof, every task of the .sby file
MRG_SBY := dv/formal/merge/merge.sby

.PHONY: formal-merge

formal-merge:
	@echo "formal-merge: order and delivery proof"
	rm -rf $(BUILD)/formal/merge_*
	mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/merge $(MRG_SBY) \
		|| { echo "formal-merge: FAIL"; exit 1; }
	@echo "formal-merge: PASS"
