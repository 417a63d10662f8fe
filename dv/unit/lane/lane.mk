# Analysis lane unit test

LANE_RTL_FILES := -Irtl/include rtl/hl_ram_1r1w.v -f rtl/hl_lane.f
LANE_TB := dv/unit/lane/tb_hl_lane.f
LANE_BUILD := $(BUILD)/test/lane
LANE_SEEDS := 1 2 3

.PHONY: test-lane test-lane-simulator lint-lane test-lane-sim test-lane-random-start test-lane-verilator

test-lane: test-lane-simulator test-lane-verilator

# The lint and the simulator half, a row of their own in the test list
test-lane-simulator: lint-lane test-lane-sim test-lane-random-start

lint-lane:
	@echo "test-lane: lint of hl_lane"
	verilator --lint-only -Wall --top-module hl_lane rtl/lint_waivers.vlt $(LANE_RTL_FILES)
	verilator --lint-only -Wall --top-module hl_lane rtl/lint_waivers.vlt $(LANE_RTL_FILES) -GCHANNELS=2
	slang -q --top hl_lane -Wextra -Werror $(LANE_RTL_FILES)
	slang -q --top hl_lane -Wextra -Werror $(LANE_RTL_FILES) -G CHANNELS=2

test-lane-sim:
	@for seed in $(LANE_SEEDS); do \
	  echo "test-lane: simulator, seed $$seed"; \
	  $(call SIM_RUN,$(LANE_TB),tb_hl_lane,$$seed) || exit 1; \
	done

# Start the unit from random register contents, so nothing relies on an initial value
test-lane-random-start:
	@for module in hl_lane hl_ram_1r1w; do \
	  echo "test-lane: simulator, $$module from a random start, seed $(SEED)"; \
	  $(call SIM_RUN,$(LANE_TB),tb_hl_lane,$(SEED),$(call SIM_TWO_STATE,$(SEED),$$module)) || exit 1; \
	done

test-lane-verilator:
	@echo "test-lane: Verilator, seed $(SEED)"
	mkdir -p $(LANE_BUILD)
	$(call VERILATOR_RUN,$(LANE_TB),tb_hl_lane,$(LANE_BUILD)/verilator,--assert $(VERILATOR_UNOPTIMIZED))
