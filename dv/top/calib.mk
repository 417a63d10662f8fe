# Top-level calibration, table and filter tests

CAL_TOP_BUILD := $(BUILD)/test/calib
# The sixteen-channel Verilator build is the one the other top-level tests share
CAL_TOP_VERILATOR = $(TOP_LEVEL_VERILATOR)
CAL_TOP_TESTS := filters cal-reset-075 cal-reset-150 cal-drift cal-live cal-idle cal-source cal-swap

CAL_ACCURACY_SCALES := 0.75 1.0 1.5 -1

.PHONY: test-top-cal $(foreach test,$(CAL_TOP_TESTS),test-top-$(test) test-top-$(test)-sim test-top-$(test)-verilator) \
	test-top-accuracy test-top-accuracy-short test-top-accuracy-short-sim test-top-accuracy-short-verilator

test-top-cal: $(foreach test,$(CAL_TOP_TESTS),test-top-$(test)) test-top-accuracy-short

# One run under either simulator, checked by the calibration checker
# $(call CAL_TOP_SIM,test,output name,extra plusargs[,channels])
CAL_TOP_SIM = mkdir -p $(CAL_TOP_BUILD)/$(2)-sim-$(SEED) && \
	$(call SIM_RUN,$(TOP_TB),tb_hl_tdc,$(SEED),+TEST=$(1) +SEED=$(SEED) +OUT=$(CAL_TOP_BUILD)/$(2)-sim-$(SEED) $(3) \
		$(call SIM_TWO_STATE,$(SEED),hl_tdc)) && \
	python3 dv/top/check_cal.py --simulator simulator $(CAL_TOP_BUILD)/$(2)-sim-$(SEED)

CAL_TOP_VERILATE = mkdir -p $(CAL_TOP_BUILD)/$(2)-verilator-$(SEED) && \
	$(call VERILATOR_EXEC,$(CAL_TOP_VERILATOR),tb_hl_tdc) +TEST=$(1) +SEED=$(SEED) \
		+verilator+error+limit+1000 +OUT=$(CAL_TOP_BUILD)/$(2)-verilator-$(SEED) $(3) \
		2>&1 | tee $(CAL_TOP_BUILD)/$(2)-verilator-$(SEED)/output.txt && \
	$(call VERILATOR_NO_ERRORS,$(CAL_TOP_BUILD)/$(2)-verilator-$(SEED)/output.txt) && \
	python3 dv/top/check_cal.py --simulator Verilator $(CAL_TOP_BUILD)/$(2)-verilator-$(SEED)

# $(call CAL_TOP_RULES,target name,test name,plusargs)
define CAL_TOP_RULES
test-top-$(1): test-top-$(1)-sim test-top-$(1)-verilator

test-top-$(1)-sim:
	@echo "test-top-$(1): simulator, seed $(SEED)"
	$$(call CAL_TOP_SIM,$(2),$(1),+TARGET=test-top-$(1)-sim $(3))

test-top-$(1)-verilator:
	@echo "test-top-$(1): Verilator, seed $(SEED)"
	$$(call CAL_TOP_VERILATE,$(2),$(1),+TARGET=test-top-$(1)-verilator $(3))
endef

$(eval $(call CAL_TOP_RULES,filters,filters,+TIMEOUT=200000))
$(eval $(call CAL_TOP_RULES,cal-reset-075,cal_reset,+SCALE=0.75 +TIMEOUT=400000))
$(eval $(call CAL_TOP_RULES,cal-reset-150,cal_reset,+SCALE=1.5 +TIMEOUT=400000))
$(eval $(call CAL_TOP_RULES,cal-drift,cal_drift,+TIMEOUT=400000))
$(eval $(call CAL_TOP_RULES,cal-live,cal_live,+TIMEOUT=400000))
$(eval $(call CAL_TOP_RULES,cal-idle,cal_idle,+TIMEOUT=400000))
$(eval $(call CAL_TOP_RULES,cal-source,cal_source,+TIMEOUT=200000))
$(eval $(call CAL_TOP_RULES,cal-swap,cal_swap,+TIMEOUT=300000))

# Interval accuracy on the two-channel build: a short run for CI, checked bit for bit
CAL_TWO_SIM = mkdir -p $(CAL_TOP_BUILD)/$(2)-sim-$(SEED) && \
	$(call SIM_RUN,$(TOP_TB),tb_hl_tdc,$(SEED),+TEST=$(1) +SEED=$(SEED) +OUT=$(CAL_TOP_BUILD)/$(2)-sim-$(SEED) $(3) \
		-G CHANNELS=2 $(call SIM_TWO_STATE,$(SEED),hl_tdc)) && \
	python3 dv/top/check_cal.py --channels 2 --simulator simulator $(CAL_TOP_BUILD)/$(2)-sim-$(SEED)

test-top-accuracy-short: test-top-accuracy-short-sim test-top-accuracy-short-verilator

test-top-accuracy-short-sim:
	@echo "test-top-accuracy-short: simulator, seed $(SEED), two channels"
	$(call CAL_TWO_SIM,accuracy,accuracy-short,+TARGET=test-top-accuracy-short-sim +SCALE=-1 +K=14 +M=6 \
		+INTERVALS=300 +TIMEOUT=300000)

test-top-accuracy-short-verilator:
	@echo "test-top-accuracy-short: Verilator, seed $(SEED), two channels"
	mkdir -p $(CAL_TOP_BUILD)/accuracy-short-verilator-$(SEED)
	$(call VERILATOR_EXEC,$(TOP_TWO_VERILATOR),tb_hl_tdc) +TEST=accuracy +SEED=$(SEED) \
		+verilator+error+limit+1000 +OUT=$(CAL_TOP_BUILD)/accuracy-short-verilator-$(SEED) \
		+TARGET=test-top-accuracy-short-verilator +SCALE=-1 +K=14 +M=6 +INTERVALS=300 +TIMEOUT=300000 \
		2>&1 | tee $(CAL_TOP_BUILD)/accuracy-short-verilator-$(SEED)/output.txt
	$(call VERILATOR_NO_ERRORS,$(CAL_TOP_BUILD)/accuracy-short-verilator-$(SEED)/output.txt)
	python3 dv/top/check_cal.py --channels 2 --simulator Verilator $(CAL_TOP_BUILD)/accuracy-short-verilator-$(SEED)

# The accuracy target: 2^18 hits per line, offsets from 2^10 pairs, 20,000 intervals per PVT scale (-1 draws one)
test-top-accuracy:
	@for scale in $(CAL_ACCURACY_SCALES); do \
	  echo "test-top-accuracy: simulator, seed $(SEED), PVT scale $$scale"; \
	  $(call CAL_TWO_SIM,accuracy,accuracy-$$scale,+TARGET=test-top-accuracy +SCALE=$$scale +K=18 +M=10 \
		+INTERVALS=20000 +TIMEOUT=4000000) || exit 1; \
	done
