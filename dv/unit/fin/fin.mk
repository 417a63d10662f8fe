# Fine-time correction and coarse counter unit test

FIN_TB := dv/unit/fin/tb_hl_fin.f
FIN_BUILD := $(BUILD)/test/fin
FIN_SEEDS := 1 2 3

.PHONY: test-fin test-fin-sim test-fin-random-start test-fin-verilator

test-fin: test-fin-sim test-fin-random-start test-fin-verilator

test-fin-sim:
	@for seed in $(FIN_SEEDS); do \
	  echo "test-fin: simulator, seed $$seed"; \
	  $(call SIM_RUN,$(FIN_TB),tb_hl_fin,$$seed) || exit 1; \
	done

# Start each unit from random register contents, so nothing relies on an initial value
test-fin-random-start:
	@for module in hl_fin hl_crs; do \
	  echo "test-fin: simulator, $$module from a random start, seed $(SEED)"; \
	  $(call SIM_RUN,$(FIN_TB),tb_hl_fin,$(SEED),$(call SIM_TWO_STATE,$(SEED),$$module)) || exit 1; \
	done

test-fin-verilator:
	@echo "test-fin: Verilator, seed $(SEED)"
	mkdir -p $(FIN_BUILD)
	$(call VERILATOR_RUN,$(FIN_TB),tb_hl_fin,$(FIN_BUILD)/verilator,--assert $(VERILATOR_UNOPTIMIZED))

# Coarse assignment proof by k-induction, at the depth set in the .sby file
COARSE_SBY := dv/formal/coarse/coarse.sby
COARSE_BUILD := $(BUILD)/formal/coarse

.PHONY: formal-coarse

formal-coarse:
	@echo "formal-coarse: SymbiYosys on $(COARSE_SBY)"
	rm -rf $(COARSE_BUILD)
	mkdir -p $(dir $(COARSE_BUILD))
	sby -f $(COARSE_SBY) -d $(COARSE_BUILD)
	@grep -q '^PASS' $(COARSE_BUILD)/status || { echo "formal-coarse: FAIL, proof not passed"; exit 1; }
	@echo "formal-coarse: PASS"
