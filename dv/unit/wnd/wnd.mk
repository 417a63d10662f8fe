# Wander unit test

WND_TB := dv/unit/wnd/tb_hl_wnd.f
WND_BUILD := $(BUILD)/test/wnd
WND_STIMULUS := $(WND_BUILD)/stimulus
# The Verilator half runs beside the simulator half, so it writes its stimulus to a folder of its own
WND_VERILATOR_STIMULUS := $(WND_BUILD)/stimulus-verilator
WND_SCENARIOS := main short
WND_TIMEOUT := 60000000
# $(call WND_COMPARE,log folder,scenario[,stimulus folder])
WND_COMPARE = python3 dv/unit/wnd/compare_wnd.py $(1)/$(2).log --intended $(or $(3),$(WND_STIMULUS))/$(2).intended

.PHONY: test-wnd test-wnd-simulator lint-wnd wnd-stimulus wnd-stimulus-verilator test-wnd-sim test-wnd-random-start \
	test-wnd-verilator

test-wnd: test-wnd-simulator test-wnd-verilator

# The lint and the simulator half, a row of their own in the test list so that they run beside the Verilator half
test-wnd-simulator: lint-wnd test-wnd-sim test-wnd-random-start

lint-wnd:
	@echo "test-wnd: lint of hl_wnd"
	verilator --lint-only -Wall --top-module hl_wnd rtl/lint_waivers.vlt -f dv/sim_models.f \
		+incdir+rtl/include rtl/hl_ram_1p.v -f rtl/hl_wnd.f
	slang -q --top hl_wnd -Wextra -Werror -f dv/sim_models.f +incdir+rtl/include rtl/hl_ram_1p.v -f rtl/hl_wnd.f

wnd-stimulus:
	@echo "test-wnd: stimulus, seed $(SEED)"
	python3 dv/unit/wnd/gen_wnd.py --out $(WND_STIMULUS) --seed $(SEED)

wnd-stimulus-verilator:
	@echo "test-wnd: stimulus for Verilator, seed $(SEED)"
	python3 dv/unit/wnd/gen_wnd.py --out $(WND_VERILATOR_STIMULUS) --seed $(SEED)

# Logs are removed first so that a stale one can never pass
test-wnd-sim: wnd-stimulus
	rm -rf $(WND_BUILD)/sim && mkdir -p $(WND_BUILD)/sim
	@for scenario in $(WND_SCENARIOS); do \
	  echo "test-wnd: simulator, $$scenario, seed $(SEED), random start state"; \
	  $(call SIM_RUN,$(WND_TB),tb_hl_wnd,$(SEED),$(call SIM_TWO_STATE,$(SEED),hl_wnd) \
	    +scenario=$$scenario +stimulus=$(WND_STIMULUS) +out=$(WND_BUILD)/sim +timeout=$(WND_TIMEOUT)) \
	    || { echo "test-wnd: simulator failed on $$scenario"; echo FAIL; exit 1; }; \
	  $(call WND_COMPARE,$(WND_BUILD)/sim,$$scenario) || exit 1; \
	done

# The short scenario from a random start of each module of the unit in turn
test-wnd-random-start: wnd-stimulus
	rm -rf $(WND_BUILD)/random-start && mkdir -p $(WND_BUILD)/random-start
	@for module in $$(sed -n 's#^rtl/\(hl_wnd[a-z_]*\)\.v$$#\1#p' rtl/hl_wnd.f); do \
	  echo "test-wnd: simulator, short, $$module from a random start, seed $(SEED)"; \
	  $(call SIM_RUN,$(WND_TB),tb_hl_wnd,$(SEED),$(call SIM_TWO_STATE,$(SEED),$$module) \
	    +scenario=short +stimulus=$(WND_STIMULUS) +out=$(WND_BUILD)/random-start +timeout=$(WND_TIMEOUT)) \
	    || { echo "test-wnd: simulator failed with $$module from a random start"; echo FAIL; exit 1; }; \
	  $(call WND_COMPARE,$(WND_BUILD)/random-start,short) || exit 1; \
	done

test-wnd-verilator: wnd-stimulus-verilator
	rm -rf $(WND_BUILD)/verilator-logs && mkdir -p $(WND_BUILD)/verilator-logs $(WND_BUILD)
	@echo "test-wnd: Verilator build"
	$(call VERILATOR_RUN,$(WND_TB),tb_hl_wnd,$(WND_BUILD)/verilator,--assert) +verilator+error+limit+1000 +scenario=short \
		+stimulus=$(WND_VERILATOR_STIMULUS) +out=$(WND_BUILD)/verilator-logs +timeout=$(WND_TIMEOUT) \
		2>&1 | tee $(WND_BUILD)/verilator-logs/output-short.txt \
		|| { echo "test-wnd: Verilator failed on short"; echo FAIL; exit 1; }
	$(call VERILATOR_NO_ERRORS,$(WND_BUILD)/verilator-logs/output-short.txt)
	$(call WND_COMPARE,$(WND_BUILD)/verilator-logs,short,$(WND_VERILATOR_STIMULUS))
	@echo "test-wnd: Verilator, main, seed $(SEED)"
	$(call VERILATOR_EXEC,$(WND_BUILD)/verilator,tb_hl_wnd) +verilator+error+limit+1000 +scenario=main \
		+stimulus=$(WND_VERILATOR_STIMULUS) +out=$(WND_BUILD)/verilator-logs +timeout=$(WND_TIMEOUT) \
		2>&1 | tee $(WND_BUILD)/verilator-logs/output-main.txt \
		|| { echo "test-wnd: Verilator failed on main"; echo FAIL; exit 1; }
	$(call VERILATOR_NO_ERRORS,$(WND_BUILD)/verilator-logs/output-main.txt)
	$(call WND_COMPARE,$(WND_BUILD)/verilator-logs,main,$(WND_VERILATOR_STIMULUS))
