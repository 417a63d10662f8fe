# Merge unit test

MRG_TB := dv/unit/mrg/tb_hl_mrg.f
MRG_BUILD := $(BUILD)/test/mrg

.PHONY: test-mrg test-mrg-sim test-mrg-verilator

test-mrg: test-mrg-sim test-mrg-verilator

# The tree starts from random register values, so only reset makes it work
test-mrg-sim:
	@echo "test-mrg: simulator, seed $(SEED)"
	$(call SIM_RUN,$(MRG_TB),tb_hl_mrg,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_mrg) \
		$(call SIM_TWO_STATE,$(SEED),hl_mrg_node) +seed=$(SEED))

test-mrg-verilator:
	@echo "test-mrg: Verilator, seed $(SEED)"
	mkdir -p $(MRG_BUILD)
	$(call VERILATOR_RUN,$(MRG_TB),tb_hl_mrg,$(MRG_BUILD)/verilator,--assert) +seed=$(SEED)
