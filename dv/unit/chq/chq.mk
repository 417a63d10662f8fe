# Channel filter and queue unit test

CHQ_RTL := dv/unit/chq/hl_chq.f
CHQ_TB := dv/unit/chq/tb_hl_chq.f
CHQ_BUILD := $(BUILD)/test/chq
CHQ_SEEDS := 1 2 3

.PHONY: test-chq lint-chq test-chq-sim test-chq-random-start test-chq-verilator

test-chq: test-chq-sim test-chq-random-start test-chq-verilator

# Lint the shipped queue and the proof size
lint-chq:
	@echo "test-chq: lint of hl_chq"
	verilator --lint-only -Wall --top-module hl_chq rtl/lint_waivers.vlt -f dv/sim_models.f -f $(CHQ_RTL)
	verilator --lint-only -Wall --top-module hl_chq rtl/lint_waivers.vlt -f dv/sim_models.f -f $(CHQ_RTL) \
	  -GQUEUE_DEPTH=4 -GCHANNELS=4 -GCHANNEL=3
	slang -q --top hl_chq -Wextra -Werror -f dv/sim_models.f -f $(CHQ_RTL)
	slang -q --top hl_chq -Wextra -Werror -f dv/sim_models.f -f $(CHQ_RTL) -G QUEUE_DEPTH=4 -G CHANNELS=4 -G CHANNEL=3

test-chq-sim:
	@for seed in $(CHQ_SEEDS); do \
	  echo "test-chq: simulator, seed $$seed"; \
	  $(call SIM_RUN,$(CHQ_TB),tb_hl_chq,$$seed) || exit 1; \
	done

# Start each module from random register contents, so nothing relies on an initial value
test-chq-random-start:
	@for module in hl_chq hl_chq_queue hl_ram_fifo hl_chq_count_fifo hl_chq_counter; do \
	  echo "test-chq: simulator, $$module from a random start, seed $(SEED)"; \
	  $(call SIM_RUN,$(CHQ_TB),tb_hl_chq,$(SEED),$(call SIM_TWO_STATE,$(SEED),$$module)) || exit 1; \
	done

test-chq-verilator:
	@echo "test-chq: Verilator, seed $(SEED)"
	mkdir -p $(CHQ_BUILD)
	$(call VERILATOR_RUN,$(CHQ_TB),tb_hl_chq,$(CHQ_BUILD)/verilator,--assert $(VERILATOR_UNOPTIMIZED))
