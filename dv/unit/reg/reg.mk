# Register block unit tests

REG_TB := dv/unit/reg/tb_hl_reg.f
REG_BUILD := $(BUILD)/test/reg

.PHONY: test-reg test-reg-sim test-reg-narrow test-reg-random-start test-reg-verilator

test-reg: test-reg-sim test-reg-narrow test-reg-random-start test-reg-verilator

test-reg-sim:
	@echo "test-reg: simulator, 16 channels, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED))

test-reg-narrow:
	@echo "test-reg: simulator, 4 channels, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED),-G CHANNELS=4)

test-reg-random-start:
	@echo "test-reg: simulator, random start state, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_reg))

test-reg-verilator:
	@echo "test-reg: Verilator, seed $(SEED)"
	mkdir -p $(REG_BUILD)
	$(call VERILATOR_RUN,$(REG_TB),tb_hl_reg,$(REG_BUILD)/verilator,--assert)
