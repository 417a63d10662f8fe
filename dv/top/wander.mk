# Top-level wander tests

WANDER_ABSENT_CHANNELS := 2
WANDER_ABSENT_BUILD := $(TOP_LEVEL_BUILD)/wander-absent
WANDER_ABSENT_TB := $(WANDER_ABSENT_BUILD)/tb_hl_tdc_no_wnd.f

.PHONY: test-top-wander-absent test-top-wander-absent-sim test-top-wander-absent-verilator wander-absent-files

# Sixteen channels at the minimum tau0, checked against the model's tags
$(eval $(call TOP_TEST_RULES,wander,+TIMEOUT=1500000))

# The build without the wander unit, at two channels to keep the Verilator build short
test-top-wander-absent: test-top-wander-absent-sim test-top-wander-absent-verilator

# The top-level file list without the wander checkers
wander-absent-files:
	$(call TOP_UNIT_LIST,$(WANDER_ABSENT_TB),rtl/hl_tdc_no_wnd.f,hl_wnd_,dv/bind/hl_wnd_,echo "+define+HL_TB_NO_WND";)

test-top-wander-absent-sim: wander-absent-files
	@echo "test-top-wander-absent: simulator, $(WANDER_ABSENT_CHANNELS) channels, seed $(SEED)"
	mkdir -p $(WANDER_ABSENT_BUILD)/sim-$(SEED)
	$(call SIM_RUN,$(WANDER_ABSENT_TB),tb_hl_tdc,$(SEED),-GCHANNELS=$(WANDER_ABSENT_CHANNELS) +TEST=wander-absent \
		+SEED=$(SEED) +OUT=$(WANDER_ABSENT_BUILD)/sim-$(SEED) +TARGET=test-top-wander-absent-sim \
		$(call SIM_TWO_STATE,$(SEED),hl_tdc))
	python3 dv/top/check_top.py --channels $(WANDER_ABSENT_CHANNELS) --simulator simulator $(WANDER_ABSENT_BUILD)/sim-$(SEED)

# The two-channel Verilator build of this list, a file target like the sixteen-channel one, so that
# make check can build it beside that one
WANDER_ABSENT_VERILATOR := $(WANDER_ABSENT_BUILD)/verilator
WANDER_ABSENT_VERILATOR_BIN := $(WANDER_ABSENT_VERILATOR)/tb_hl_tdc

.PHONY: build-top-verilator-no-wnd

build-top-verilator-no-wnd: $(WANDER_ABSENT_VERILATOR_BIN)

$(WANDER_ABSENT_VERILATOR_BIN): $(TOP_VERILATOR_SOURCES)
	@echo "build-top-verilator-no-wnd: $(WANDER_ABSENT_CHANNELS) channels, HAS_WND = 0"
	rm -f $@
	$(call TOP_UNIT_LIST,$(WANDER_ABSENT_TB),rtl/hl_tdc_no_wnd.f,hl_wnd_,dv/bind/hl_wnd_,echo "+define+HL_TB_NO_WND";)
	$(call VERILATOR_BUILD,$(WANDER_ABSENT_TB),tb_hl_tdc,$(WANDER_ABSENT_VERILATOR),-GCHANNELS=$(WANDER_ABSENT_CHANNELS) \
		$(call VERILATOR_TOP_OPTIONS,tb_hl_tdc))

test-top-wander-absent-verilator: wander-absent-files $(WANDER_ABSENT_VERILATOR_BIN)
	@echo "test-top-wander-absent: Verilator, $(WANDER_ABSENT_CHANNELS) channels, seed $(SEED)"
	mkdir -p $(WANDER_ABSENT_BUILD)/verilator-$(SEED)
	$(call VERILATOR_EXEC,$(WANDER_ABSENT_VERILATOR),tb_hl_tdc) \
		+TEST=wander-absent +SEED=$(SEED) +verilator+error+limit+1000 +OUT=$(WANDER_ABSENT_BUILD)/verilator-$(SEED) \
		+TARGET=test-top-wander-absent-verilator 2>&1 | tee $(WANDER_ABSENT_BUILD)/verilator-$(SEED)/output.txt
	$(call VERILATOR_NO_ERRORS,$(WANDER_ABSENT_BUILD)/verilator-$(SEED)/output.txt)
	python3 dv/top/check_top.py --channels $(WANDER_ABSENT_CHANNELS) --simulator Verilator $(WANDER_ABSENT_BUILD)/verilator-$(SEED)
