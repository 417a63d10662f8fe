# Stream writer unit test

DMA_RTL := dv/unit/dma/hl_dma.f
DMA_TB := dv/unit/dma/tb_hl_dma.f
DMA_BUILD := $(BUILD)/test/dma

.PHONY: test-dma test-dma-sim test-dma-verilator lint-dma

test-dma: lint-dma test-dma-sim test-dma-verilator

lint-dma:
	@echo "test-dma: lint of hl_dma"
	verilator --lint-only -Wall --top-module hl_dma rtl/lint_waivers.vlt -f dv/sim_models.f -f $(DMA_RTL)
	slang -q --top hl_dma -Wextra -Werror -f dv/sim_models.f -f $(DMA_RTL)

test-dma-sim:
	@echo "test-dma: simulator, seed $(SEED), random start state"
	$(call SIM_RUN,$(DMA_TB),tb_hl_dma,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_dma))

test-dma-verilator:
	@echo "test-dma: Verilator, seed $(SEED)"
	mkdir -p $(DMA_BUILD)
	$(call VERILATOR_RUN,$(DMA_TB),tb_hl_dma,$(DMA_BUILD)/verilator,--assert)

# Proofs at reduced sizes: the space check by induction, record order to a
# bounded depth, and covers that show the wrapped ring within that depth
DMA_FORMAL := dv/formal/dma
DMA_FORMAL_BUILD := $(abspath $(BUILD))/formal/dma

.PHONY: formal-dma formal-dma-space formal-dma-order formal-dma-reach

formal-dma: formal-dma-space formal-dma-order formal-dma-reach

formal-dma-space formal-dma-order formal-dma-reach: formal-dma-%:
	@echo "formal-dma: $*"
	cd $(DMA_FORMAL) && sby -f -d $(DMA_FORMAL_BUILD)/$* hl_dma.sby $*
