# Register block unit tests

REG_TB := dv/unit/reg/tb_hl_reg.f
REG_HEADER_TB := dv/unit/reg/tb_hl_tdc_regs.f
REG_HEADER_DPI := dv/unit/reg/hl_tdc_regs_dpi.c
REG_BUILD := $(BUILD)/test/reg
REG_CFLAGS := -std=c99 -Wall -Wextra -Werror -pedantic

.PHONY: test-reg test-reg-sim test-reg-narrow test-reg-random-start test-reg-verilator
.PHONY: test-reg-header test-reg-header-compile test-reg-header-sim test-reg-header-narrow test-reg-header-verilator

test-reg: test-reg-sim test-reg-narrow test-reg-random-start test-reg-verilator test-reg-header

test-reg-sim:
	@echo "test-reg: simulator, 16 channels, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED))

test-reg-narrow:
	@echo "test-reg: simulator, 4 channels, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED),-G CHANNELS=4)
	@echo "test-reg: simulator, 2 channels, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED),-G CHANNELS=2)
	@echo "test-reg: simulator, 2 channels, no histogram or wander unit, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED),-G CHANNELS=2 -G HAS_HST=0 -G HAS_WND=0)

test-reg-random-start:
	@echo "test-reg: simulator, random start state, seed $(SEED)"
	$(call SIM_RUN,$(REG_TB),tb_hl_reg,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_reg))

test-reg-verilator:
	@echo "test-reg: Verilator, seed $(SEED)"
	mkdir -p $(REG_BUILD)
	$(call VERILATOR_RUN,$(REG_TB),tb_hl_reg,$(REG_BUILD)/verilator,--assert $(VERILATOR_UNOPTIMIZED))

# Software register header against the register block
test-reg-header: test-reg-header-compile test-reg-header-sim test-reg-header-narrow test-reg-header-verilator

test-reg-header-compile:
	@echo "test-reg-header: compile the header strictly"
	mkdir -p $(REG_BUILD)
	gcc $(REG_CFLAGS) -c $(REG_HEADER_DPI) -o $(REG_BUILD)/hl_tdc_regs_dpi.o

test-reg-header-sim:
	@echo "test-reg-header: simulator, seed $(SEED)"
	$(call SIM_RUN,$(REG_HEADER_TB),tb_hl_tdc_regs,$(SEED),$(REG_HEADER_DPI))

test-reg-header-narrow:
	@echo "test-reg-header: simulator, 2 channels, seed $(SEED)"
	$(call SIM_RUN,$(REG_HEADER_TB),tb_hl_tdc_regs,$(SEED),$(REG_HEADER_DPI) -G CHANNELS=2)

test-reg-header-verilator:
	@echo "test-reg-header: Verilator, seed $(SEED)"
	mkdir -p $(REG_BUILD)
	$(call VERILATOR_RUN,$(REG_HEADER_TB),tb_hl_tdc_regs,$(REG_BUILD)/verilator-header,--assert $(abspath $(REG_HEADER_DPI)))
