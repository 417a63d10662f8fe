# Compression encoder unit test

CMP_TB := dv/unit/cmp/tb_hl_cmp.f
CMP_DMA_TB := dv/unit/cmp/tb_hl_cmp_dma.f
CMP_BUILD := $(BUILD)/test/cmp

.PHONY: test-cmp test-cmp-sim test-cmp-verilator test-cmp-dma-sim lint-cmp

test-cmp: lint-cmp test-cmp-sim test-cmp-verilator test-cmp-dma-sim

lint-cmp:
	@echo "test-cmp: lint of hl_cmp"
	verilator --lint-only -Wall --top-module hl_cmp rtl/lint_waivers.vlt -f dv/unit/cmp/hl_cmp.f
	slang -q --top hl_cmp -Wextra -Werror -f dv/unit/cmp/hl_cmp.f

test-cmp-sim:
	@echo "test-cmp: simulator, seed $(SEED), random start state"
	$(call SIM_RUN,$(CMP_TB),tb_hl_cmp,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_cmp))

test-cmp-verilator:
	@echo "test-cmp: Verilator, seed $(SEED)"
	mkdir -p $(CMP_BUILD)
	$(call VERILATOR_RUN,$(CMP_TB),tb_hl_cmp,$(CMP_BUILD)/verilator,--assert)

test-cmp-dma-sim:
	@echo "test-cmp: held tags in the stream writer, simulator, seed $(SEED)"
	$(call SIM_RUN,$(CMP_DMA_TB),tb_hl_cmp_dma,$(SEED))
