# RAM wrapper unit tests

RAM_TB := dv/unit/ram/tb_hl_ram_1r1w.f
RAM_1P_TB := dv/unit/ram/tb_hl_ram_1p.f
RAM_BUILD := $(BUILD)/test/ram

.PHONY: test-ram test-ram-sim test-ram-verilator

test-ram: test-ram-sim test-ram-verilator

test-ram-sim:
	@echo "test-ram: simulator, seed $(SEED)"
	$(call SIM_RUN,$(RAM_TB),tb_hl_ram_1r1w,$(SEED))
	@echo "test-ram: one-port wrapper, simulator, seed $(SEED)"
	$(call SIM_RUN,$(RAM_1P_TB),tb_hl_ram_1p,$(SEED))

test-ram-verilator:
	@echo "test-ram: Verilator, seed $(SEED)"
	mkdir -p $(RAM_BUILD)
	$(call VERILATOR_RUN,$(RAM_TB),tb_hl_ram_1r1w,$(RAM_BUILD)/verilator)
	@echo "test-ram: one-port wrapper, Verilator, seed $(SEED)"
	$(call VERILATOR_RUN,$(RAM_1P_TB),tb_hl_ram_1p,$(RAM_BUILD)/verilator-1p)
