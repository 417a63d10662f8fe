# Top-level tests

TOP_TB := dv/top/tb_hl_tdc.f
TOP_LEVEL_BUILD := $(BUILD)/test/top-level
TOP_LEVEL_VERILATOR := $(TOP_LEVEL_BUILD)/verilator
TOP_TESTS := main stream corners resets

.PHONY: test-top test-top-env test-top-delay-line test-top-axi \
	$(foreach test,$(TOP_TESTS),test-top-$(test) test-top-$(test)-sim test-top-$(test)-verilator)

test-top: test-top-env $(foreach test,$(TOP_TESTS),test-top-$(test))

# Environment self-checks
test-top-env: test-top-delay-line test-top-axi

test-top-delay-line:
	@echo "test-top-delay-line: simulator, seed $(SEED)"
	$(call SIM_RUN,dv/top/tb_hl_delay_line.f,tb_hl_delay_line,$(SEED),+SEED=$(SEED))
	@echo "test-top-delay-line: Verilator, seed $(SEED)"
	mkdir -p $(TOP_LEVEL_BUILD)
	$(call VERILATOR_RUN,dv/top/tb_hl_delay_line.f,tb_hl_delay_line,$(TOP_LEVEL_BUILD)/delay_line) +SEED=$(SEED)

test-top-axi:
	@echo "test-top-axi: simulator, seed $(SEED)"
	$(call SIM_RUN,dv/top/tb_hl_axi_env.f,tb_hl_axi_env,$(SEED),+SEED=$(SEED))
	@echo "test-top-axi: Verilator, seed $(SEED)"
	mkdir -p $(TOP_LEVEL_BUILD)
	$(call VERILATOR_RUN,dv/top/tb_hl_axi_env.f,tb_hl_axi_env,$(TOP_LEVEL_BUILD)/axi) +SEED=$(SEED)

# One top-level test under either simulator, its run checked against the model.
# A run that passed leaves a stamp, so a later target can use it.
# $(call TOP_SIM,test,output name,extra plusargs)
TOP_SIM = mkdir -p $(TOP_LEVEL_BUILD)/$(2)-sim-$(SEED) && rm -f $(TOP_LEVEL_BUILD)/$(2)-sim-$(SEED)/passed && \
	$(call SIM_RUN,$(TOP_TB),tb_hl_tdc,$(SEED),+TEST=$(1) +SEED=$(SEED) +OUT=$(TOP_LEVEL_BUILD)/$(2)-sim-$(SEED) $(3) \
		$(call SIM_TWO_STATE,$(SEED),hl_tdc)) && \
	python3 dv/top/check_top.py --simulator simulator $(TOP_LEVEL_BUILD)/$(2)-sim-$(SEED) && \
	touch $(TOP_LEVEL_BUILD)/$(2)-sim-$(SEED)/passed

# One Verilator build of the sixteen-channel testbench serves every top-level
# test. It is a file target, so tests that run side by side never rebuild it.
TOP_VERILATOR_BIN := $(TOP_LEVEL_VERILATOR)/tb_hl_tdc
TOP_VERILATOR_SOURCES := $(wildcard rtl/*.v rtl/*.f rtl/include/*.vh dv/bind/*.sv dv/models/*.v dv/axi/*.sv dv/axi/*.svh \
	dv/top/*.sv dv/top/*.svh dv/top/*.f dv/sim_models.f dv/verilator_top.vlt)

.PHONY: build-top-verilator

build-top-verilator: $(TOP_VERILATOR_BIN)

$(TOP_VERILATOR_BIN): $(TOP_VERILATOR_SOURCES)
	@echo "build-top-verilator: sixteen channels"
	rm -f $@
	mkdir -p $(TOP_LEVEL_BUILD)
	$(call VERILATOR_BUILD,$(TOP_TB),tb_hl_tdc,$(TOP_LEVEL_VERILATOR),$(call VERILATOR_TOP_OPTIONS,tb_hl_tdc))

# The two-channel build of the accuracy and offset tests, made once for both like the one above
TOP_TWO_VERILATOR := $(BUILD)/test/calib/verilator-two
TOP_TWO_VERILATOR_BIN := $(TOP_TWO_VERILATOR)/tb_hl_tdc

.PHONY: build-top-verilator-two

build-top-verilator-two: $(TOP_TWO_VERILATOR_BIN)

$(TOP_TWO_VERILATOR_BIN): $(TOP_VERILATOR_SOURCES)
	@echo "build-top-verilator-two: two channels"
	rm -f $@
	mkdir -p $(dir $(TOP_TWO_VERILATOR))
	$(call VERILATOR_BUILD,$(TOP_TB),tb_hl_tdc,$(TOP_TWO_VERILATOR),-GCHANNELS=2 $(call VERILATOR_TOP_OPTIONS,tb_hl_tdc))

# The build without the histogram unit, at two channels, for test-top-no-hst-verilator
$(TOP_NO_HST_VERILATOR_BIN): $(TOP_VERILATOR_SOURCES)
	@echo "build-top-verilator-no-hst: two channels, HAS_HST = 0"
	rm -f $@
	$(call TOP_UNIT_LIST,$(TOP_NO_HST_TB),rtl/hl_tdc_no_hst.f,hl_hst_,hl_hst)
	$(call VERILATOR_BUILD,$(TOP_NO_HST_TB),tb_hl_tdc,$(TOP_NO_HST_VERILATOR),-GCHANNELS=2 -GHAS_HST=0 \
		$(call VERILATOR_TOP_OPTIONS,tb_hl_tdc))

# The top-level file list of a build without one unit: the build's RTL list in
# place of the full one, and none of the unit's checkers. It is written whole
# and then moved, because both halves of a test make it.
# $(call TOP_UNIT_LIST,output,RTL list,checker prefix,pattern that must be gone[,first line])
TOP_UNIT_LIST = mkdir -p $(dir $(1)) && \
	list=$(1).$$$$; \
	{ $(5) sed -e 's\#^rtl/hl_tdc.f$$\#$(2)\#' -e '/^dv\/bind\/$(3)/d' $(TOP_TB); } > $$list && \
	grep -qx '$(2)' $$list && \
	! grep -q '$(4)' $$list && \
	mv -f $$list $(1)

TOP_VERILATE = mkdir -p $(TOP_LEVEL_BUILD)/$(2)-verilator-$(SEED) && \
	$(call VERILATOR_EXEC,$(TOP_LEVEL_VERILATOR),tb_hl_tdc) +TEST=$(1) +SEED=$(SEED) \
		+verilator+error+limit+1000 +OUT=$(TOP_LEVEL_BUILD)/$(2)-verilator-$(SEED) $(3) \
		2>&1 | tee $(TOP_LEVEL_BUILD)/$(2)-verilator-$(SEED)/output.txt && \
	$(call VERILATOR_NO_ERRORS,$(TOP_LEVEL_BUILD)/$(2)-verilator-$(SEED)/output.txt) && \
	python3 dv/top/check_top.py --simulator Verilator $(TOP_LEVEL_BUILD)/$(2)-verilator-$(SEED)

define TOP_TEST_RULES
test-top-$(1): test-top-$(1)-sim test-top-$(1)-verilator

test-top-$(1)-sim:
	@echo "test-top-$(1): simulator, seed $(SEED)"
	$$(call TOP_SIM,$(1),$(1),+TARGET=test-top-$(1)-sim $(2))

test-top-$(1)-verilator: $(TOP_VERILATOR_BIN)
	@echo "test-top-$(1): Verilator, seed $(SEED)"
	$$(call TOP_VERILATE,$(1),$(1),+TARGET=test-top-$(1)-verilator $(2))
endef

$(eval $(call TOP_TEST_RULES,main,))
$(eval $(call TOP_TEST_RULES,stream,+TAGS=65536 +TIMEOUT=400000))
$(eval $(call TOP_TEST_RULES,corners,))
$(eval $(call TOP_TEST_RULES,resets,))

# The analysis, calibration, compression and hardening tests, whose files are read before this one,
# run the same builds
$(foreach test,$(TOP_ANALYSIS_TESTS),test-top-$(test)-verilator) test-top-stream-long-verilator \
	$(foreach test,$(TOP_CMP_TESTS),test-top-$(test)-verilator) test-top-cmp-stream-long-verilator \
	$(foreach test,$(CAL_TOP_TESTS),test-top-$(test)-verilator) \
	$(foreach test,$(HARDENING_CAL_TESTS) $(HARDENING_TOP_TESTS),test-top-$(test)-verilator): $(TOP_VERILATOR_BIN)
test-top-accuracy-short-verilator test-top-offset-close-verilator: $(TOP_TWO_VERILATOR_BIN)
