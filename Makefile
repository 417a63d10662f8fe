# Handloom-TDC build

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

BUILD := build
SEED ?= 1

# ASAP7 macros and their simulation models
PLATFORM := $(FLOW_HOME)/platforms/asap7
MACRO_CELLS := fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
MACRO_MODELS := $(foreach cell,$(MACRO_CELLS),dv/models/$(cell).v)

# Slow-corner libraries for synthesis
SYNTH_CELL_LIBS := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,$(PLATFORM)/lib/NLDM/asap7sc7p5t_$(group))
SYNTH_MACRO_LIBS := $(foreach cell,$(MACRO_CELLS),$(PLATFORM)/lib/NLDM/$(cell).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Registers that drive the write pins of a whole bank of RAM macros, the
# horizons that every measurement context and histogram bank reads, the
# pending pops of the coincidence step buffers, the head and next entries of
# each bank's start buffer, the magnitude that every digit product of a
# context's square reads and the flush that joins the reset of every channel
# register get copies
SYNTH_COPIES := *u_rmw.write_* *u_msr.horizon_4_reg* *u_hst.horizon_2_reg* *u_fifo.pending_reg* \
	*u_start_fifo.g_head_register.* *u_square.magnitude_reg* *u_reset.flush_reg*

# Synthesis buffers every net with more loads than this
SYNTH_MAX_FANOUT := 16

REQUIRED_TOOLS := verilator slang sby yosys-abc python3 gcc shuf

include tools/tools.mk
include $(wildcard dv/*.mk dv/*/*.mk dv/*/*/*.mk)

.PHONY: all check check-full check-top check-top-long check-top-verilator check-top-verilator-long check-unit check-unit-long \
	check-static lint lint-full lint-no-hst lint-no-wnd test elab synth check-tools versions clean

all: lint test elab

# Everything CI runs: the top-level tests under each simulator, the unit tests
# and the static checks with the proofs and mutants run side by side, then the
# coverage report on the counts that the Verilator runs left. The report runs
# even when a group failed, so its figures are never lost.
check:
	rm -rf $(COVERAGE_DATA)
	status=0; \
	$(MAKE) --no-print-directory -k -j 4 check-top check-top-verilator check-unit check-static || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Each group starts its own makes without the job server of this one. The job
# counts follow the cores: on eight, the top-level simulator group, which has
# the most test time, runs four tests at a time, the unit and Verilator groups
# three and the proofs four. On two cores every group runs one at a time.
NPROC := $(shell nproc)
at_least_one = $(if $(filter-out 0,$(1)),$(1),1)
CHECK_TOP_JOBS ?= $(call at_least_one,$(shell echo $$(( $(NPROC) / 2 ))))
CHECK_TEST_JOBS ?= $(call at_least_one,$(shell echo $$(( $(NPROC) * 3 / 8 ))))
CHECK_VERILATOR_JOBS ?= $(call at_least_one,$(shell echo $$(( $(NPROC) * 3 / 8 ))))
CHECK_FORMAL_JOBS ?= $(call at_least_one,$(shell echo $$(( $(NPROC) / 2 ))))

# The top-level Verilator builds are the longest chain of the check, so the
# other groups run at a lower priority and leave them the cores they need.
CHECK_NICE ?= nice -n 10

# Tests run side by side, so the Verilator build inside a test compiles on one
# job. More jobs than cores cost CPU time: the build of the measurement bus
# test took 20 CPU-s on one job and 29 CPU-s on eight, both on one core. The
# two top-level builds made side by side take half the cores each.
CHECK_TEST_BUILD_JOBS ?= 1
CHECK_TOP_BUILD_JOBS ?= $(call at_least_one,$(shell echo $$(( $(NPROC) / 2 ))))

check-top:
	MAKEFLAGS= TEST_JOBS=$(CHECK_TOP_JOBS) VERILATOR_JOBS=$(CHECK_TEST_BUILD_JOBS) $(CHECK_NICE) \
		dv/run_tests.sh dv/testlist.txt top

# The Verilator builds of the top level are made before the tests: the
# sixteen-channel one beside the two-channel ones without the histogram or the
# wander unit, which follow each other. Each compiles a testbench of about
# 30 MB of C++ in up to 4 GB, so no more than two run at a time.
TOP_VERILATOR_BUILDS := build-top-verilator build-top-verilator-without-units

.PHONY: build-top-verilator-without-units

build-top-verilator-without-units:
	$(MAKE) --no-print-directory build-top-verilator-no-hst
	$(MAKE) --no-print-directory build-top-verilator-no-wnd

check-top-verilator:
	MAKEFLAGS= VERILATOR_JOBS=$(CHECK_TOP_BUILD_JOBS) \
		/usr/bin/time -f 'top-level Verilator builds: %e s, %U s user, %S s system' \
		$(MAKE) --no-print-directory -j 2 $(TOP_VERILATOR_BUILDS)
	MAKEFLAGS= TEST_JOBS=$(CHECK_VERILATOR_JOBS) dv/run_tests.sh dv/testlist.txt top-verilator

# Every half of every test on the list: make check, then the halves it leaves out
check-full:
	status=0; \
	$(MAKE) --no-print-directory check || status=1; \
	$(MAKE) --no-print-directory -k -j 3 check-top-long check-top-verilator-long check-unit-long || status=1; \
	exit $$status

# The simulator halves that make check leaves out
check-top-long:
	MAKEFLAGS= TEST_JOBS=$(CHECK_TOP_JOBS) VERILATOR_JOBS=$(CHECK_TEST_BUILD_JOBS) dv/run_tests.sh dv/testlist.txt top-long

# The Verilator halves that make check leaves out, with the build they share
check-top-verilator-long:
	MAKEFLAGS= VERILATOR_JOBS=$(CHECK_TOP_BUILD_JOBS) $(MAKE) --no-print-directory -j 2 build-top-verilator build-top-verilator-two
	MAKEFLAGS= TEST_JOBS=$(CHECK_VERILATOR_JOBS) dv/run_tests.sh dv/testlist.txt top-verilator-long

check-unit:
	MAKEFLAGS= TEST_JOBS=$(CHECK_TEST_JOBS) VERILATOR_JOBS=$(CHECK_TEST_BUILD_JOBS) $(CHECK_NICE) \
		dv/run_tests.sh dv/testlist.txt unit

# The unit test halves that make check leaves out
check-unit-long:
	MAKEFLAGS= TEST_JOBS=$(CHECK_TEST_JOBS) VERILATOR_JOBS=$(CHECK_TEST_BUILD_JOBS) dv/run_tests.sh dv/testlist.txt unit-long

check-static:
	MAKEFLAGS= $(CHECK_NICE) $(MAKE) --no-print-directory -j 4 lint-full lint-no-hst lint-no-wnd elab
	MAKEFLAGS= $(CHECK_NICE) $(MAKE) --no-print-directory -j $(CHECK_FORMAL_JOBS) formal
	MAKEFLAGS= $(CHECK_NICE) $(MAKE) --no-print-directory mutants
	MAKEFLAGS= $(MAKE) --no-print-directory check-test-plan

# Lint
LINT_TOP ?= hl_tdc
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(LINT_TOP) rtl/lint_waivers.vlt -f dv/sim_models.f
SLANG_LINT = slang -q --top $(LINT_TOP) -Wextra -Werror -f dv/sim_models.f

lint: lint-full lint-no-hst lint-no-wnd

lint-full:
	@echo "lint: full build"
	$(VERILATOR_LINT) -f rtl/hl_tdc.f
	$(SLANG_LINT) -f rtl/hl_tdc.f

lint-no-hst:
	@echo "lint: build without histograms"
	$(VERILATOR_LINT) -f rtl/hl_tdc_no_hst.f -GHAS_HST=0
	$(SLANG_LINT) -f rtl/hl_tdc_no_hst.f -G HAS_HST=0

lint-no-wnd:
	@echo "lint: build without wander analysis"
	$(VERILATOR_LINT) -f rtl/hl_tdc_no_wnd.f -GHAS_WND=0
	$(SLANG_LINT) -f rtl/hl_tdc_no_wnd.f -G HAS_WND=0

# Tests
test:
	dv/run_tests.sh dv/testlist.txt

# Verilator build of a testbench, for the second simulator and for coverage
# $(call VERILATOR_BUILD,file list,top,build folder[,more options])
VERILATOR_JOBS ?= $(NPROC)
VERILATOR_BUILD = cover_points=$$(dv/coverage/cover_files.sh $(1)) && \
	MAKEFILES=$(CURDIR)/dv/verilator_hier.mk verilator --binary --timing --timescale 1ns/1ps --x-assign unique --x-initial unique \
	$(VERILATOR_COVERAGE) -Wno-fatal -j $(VERILATOR_JOBS) --top-module $(2) -f $(1) $$cover_points \
	-Mdir $(3) -o $(2) $(4) > $(3).build.log 2>&1 || { tail -n 40 $(3).build.log; exit 1; }

# Every Verilator build counts lines, branches and the test plan's cover
# points, so the tests that CI runs also give the coverage. The cover points
# of the units in the build's file list are added to it, because a bind to a
# module that the build lacks fails. Lines and branches are counted in rtl/ and
# the checkers only (dv/coverage/testbench.vlt). Each run leaves its counts in
# files of its own, named after the make target and the shell's process.
VERILATOR_COVERAGE ?= --coverage-line --coverage-user dv/coverage/testbench.vlt
COVERAGE_DATA := $(abspath $(BUILD))/coverage/data
VERILATOR_COVERAGE_FILES = +verilator+coverage+file+$(COVERAGE_DATA)/$@.$$$$.dat +COVER_POINTS=$(COVERAGE_DATA)/$@.$$$$.points

# For builds whose run takes seconds, the C++ is compiled without optimization.
# The run is several times slower, but the compile saves more than the run loses.
VERILATOR_UNOPTIMIZED := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

# Run a Verilator build with its seed and a random start state
# $(call VERILATOR_EXEC,build folder,top)
VERILATOR_EXEC = mkdir -p $(COVERAGE_DATA) && $(1)/$(2) +verilator+seed+$(SEED) +verilator+rand+reset+2 $(VERILATOR_COVERAGE_FILES)

# The top-level and wander runs pass +verilator+error+limit+1000 to go on past
# an error, and such a run exits 0 however many errors it printed. Their output
# is kept and searched, so that an $error or a failed assertion fails the test,
# as it does in the simulator.
# $(call VERILATOR_NO_ERRORS,output file)
VERILATOR_NO_ERRORS = test -s $(1) && { ! grep -m 20 '%Error' $(1) || { echo "Verilator reported errors, see $(1)"; false; }; }

# Build and run in one step
# $(call VERILATOR_RUN,file list,top,build folder[,more options])
VERILATOR_RUN = $(call VERILATOR_BUILD,$(1),$(2),$(3),$(4)); $(call VERILATOR_EXEC,$(3),$(2))

# Options for the builds of the whole block. The capture line is built once
# as its own block for its 64 instances, and the modules stay apart, so the
# C++ stays small enough to compile in minutes. The testbench's initial block
# takes every test task inline and becomes one very large function, so its
# class is compiled without optimization, and without the precompiled header,
# which is only valid for the optimized flags. Assertions are on by default
# in this Verilator, and --assert keeps them on in a version whose default
# differs.
# $(call VERILATOR_TOP_OPTIONS,top)
VERILATOR_TOP_OPTIONS = --assert --hierarchical -fno-inline dv/verilator_top.vlt \
	-MAKEFLAGS '--eval=V$(1)_$(1)__%.o:OPT_FAST=-O0' -MAKEFLAGS '--eval=V$(1)_$(1)__%.o:VK_PCH_I_FAST='

# Elaboration check
ELAB_TOP ?= hl_tdc
ELAB_FILES ?= rtl/hl_tdc.f
ELAB_PARAMS ?=

elab:
	@echo "elab: $(ELAB_TOP) from $(ELAB_FILES) $(ELAB_PARAMS)"
	$(call ELAB,$(ELAB_FILES),$(ELAB_TOP),$(ELAB_PARAMS))
	@echo "elab: passed"
	@echo "elab: build without histograms"
	$(call ELAB,rtl/hl_tdc_no_hst.f,hl_tdc,HAS_HST=0)
	@echo "elab: build without wander analysis"
	$(call ELAB,rtl/hl_tdc_no_wnd.f,hl_tdc,HAS_WND=0)
	@echo "elab: every shipped build passed"

# Synthesis of the sixteen-channel build at the slow corner
SYNTH_TOP ?= hl_tdc
SYNTH_FILES ?= rtl/hl_tdc.f
SYNTH_PARAMS ?=

# The limit of each build: the least worst ideal slack in ps, the most
# endpoints failing the ideal timing, and the least slack in ps of every path
# by the layout estimate
SYNTH_LIMIT_FULL := 0 0 0
SYNTH_LIMIT_LAYOUT := 0 0 0

# Only the sixteen-channel build and the layout build have a limit
SYNTH_BUILD_NAME = $(if $(filter hl_tdc,$(SYNTH_TOP)),$(if $(filter rtl/hl_tdc.f,$(SYNTH_FILES)),$(if $(strip $(SYNTH_PARAMS)),$(if $(filter $(strip $(SYNTH_PARAMS)),$(LAYOUT_PARAMS)),layout),full)))
SYNTH_LIMIT = $(if $(filter full,$(SYNTH_BUILD_NAME)),$(SYNTH_LIMIT_FULL),$(if $(filter layout,$(SYNTH_BUILD_NAME)),$(SYNTH_LIMIT_LAYOUT)))

synth_limit_check = $(call SYNTH_CHECK,$(1),$(2),$(word 1,$(3)),$(word 2,$(3)),$(word 3,$(3)))

synth:
	$(call SYNTH,$(SYNTH_FILES),$(SYNTH_TOP),syn/hl_tdc.sdc,$(BUILD)/synth,$(SYNTH_PARAMS))
	$(if $(SYNTH_LIMIT),$(call synth_limit_check,$(BUILD)/synth,$(SYNTH_BUILD_NAME) build,$(SYNTH_LIMIT)),\
		@echo "synth: the synthesis notes state no limit for this build, so its figures in $(BUILD)/synth are not judged")

# Layout at the reduced size: two channels and one histogram bank, with every
# unit. Each stage is a file target on the sources before it, so the checks of
# the routed netlist reuse a layout that is up to date.
LAYOUT_PARAMS := CHANNELS=2 HST_BANKS=1
LAYOUT_BUILD := $(BUILD)/layout
LAYOUT_SYNTH := $(LAYOUT_BUILD)/synth
LAYOUT_NETLIST := $(LAYOUT_SYNTH)/hl_tdc.v
LAYOUT_FLOW := $(LAYOUT_BUILD)/flow
LAYOUT_RESULTS := $(LAYOUT_FLOW)/results/asap7/hl_tdc/base
LAYOUT_REPORTS := $(LAYOUT_FLOW)/reports/asap7/hl_tdc/base
LAYOUT_ROUTED := $(LAYOUT_RESULTS)/6_final.v
LAYOUT_GDS := $(LAYOUT_RESULTS)/6_final.gds
LAYOUT_RTL := $(wildcard rtl/*.v rtl/*.f rtl/include/*) $(MACRO_MODELS) syn/hl_tdc.sdc tools/synth.tcl

.PHONY: pnr layout-synth equiv equiv-synth test-gate pnr-trials

layout-synth: $(LAYOUT_NETLIST)
	$(call synth_limit_check,$(LAYOUT_SYNTH),layout build,$(SYNTH_LIMIT_LAYOUT))

$(LAYOUT_NETLIST): $(LAYOUT_RTL)
	rm -rf $(LAYOUT_SYNTH)
	$(call SYNTH,rtl/hl_tdc.f,hl_tdc,syn/hl_tdc.sdc,$(LAYOUT_SYNTH),$(LAYOUT_PARAMS),$(LAYOUT_SYNTH)/stages)

$(LAYOUT_ROUTED): $(LAYOUT_NETLIST) $(wildcard syn/layout/*.mk syn/layout/*.tcl)
	rm -rf $(LAYOUT_FLOW)
	$(call PNR_FLOW,syn/layout/config.mk,$(LAYOUT_FLOW),$(LAYOUT_NETLIST),finish) 2>&1 \
		| tee $(LAYOUT_BUILD)/flow.log | { grep -E '^(Elapsed|Log|Error|\[ERROR)|^make' || true; } \
		|| { rm -f $@; echo "pnr: the flow failed, see $(LAYOUT_BUILD)/flow.log"; exit 1; }
	test -f $(LAYOUT_GDS) || { rm -f $@; echo "pnr: the flow wrote no final layout, see $(LAYOUT_BUILD)/flow.log"; exit 1; }
	test -f $@ || { echo "pnr: the flow wrote no routed netlist, see $(LAYOUT_BUILD)/flow.log"; exit 1; }

pnr: $(LAYOUT_ROUTED)
	python3 syn/layout/figures.py $(LAYOUT_REPORTS)

# Layout trials of one macro each, a few registers around it, through the
# layout's own settings. The core is given more room, because one macro fills
# the core that the layout's utilization would give so small a design.
TRIAL_BUILD := $(BUILD)/trial
TRIAL_UTILIZATION := 10
TRIALS := regfile_128x64 regfile_128x64_strip ram_256x256 ram_256x32 ram_128x64 ram_2048x39

# $(call LAYOUT_TRIAL,trial,KIND of the trial design,macro,1 for the M4 strip obstruction)
define LAYOUT_TRIAL
.PHONY: pnr-trial-$(1)
pnr-trial-$(1): SYNTH_MACRO_LIBS = $(PLATFORM)/lib/NLDM/$(3).lib
pnr-trial-$(1): SYNTH_COPIES =
pnr-trial-$(1): SYNTH_MAX_FANOUT =
pnr-trial-$(1):
	rm -rf $(TRIAL_BUILD)/$(1)
	$$(call SYNTH,syn/trial/hl_ram_trial.f,hl_ram_trial,syn/hl_tdc.sdc,$(TRIAL_BUILD)/$(1)/synth,KIND=$(2)) > /dev/null
	$$(call PNR_FLOW,syn/layout/config.mk,$(TRIAL_BUILD)/$(1)/flow,$(TRIAL_BUILD)/$(1)/synth/hl_ram_trial.v,\
		DESIGN_NAME=hl_ram_trial LAYOUT_MACROS=$(3) MACRO_STRIP=$(4) CORE_UTILIZATION=$(TRIAL_UTILIZATION) finish) \
		> $(TRIAL_BUILD)/$(1)/flow.log 2>&1 || { echo "pnr-trial-$(1): the flow failed, see $(TRIAL_BUILD)/$(1)/flow.log"; exit 1; }
	test -f $(TRIAL_BUILD)/$(1)/flow/results/asap7/hl_ram_trial/base/6_final.gds \
		|| { echo "pnr-trial-$(1): the flow wrote no final layout, see $(TRIAL_BUILD)/$(1)/flow.log"; exit 1; }
	python3 syn/layout/figures.py $(TRIAL_BUILD)/$(1)/flow/reports/asap7/hl_ram_trial/base
endef

$(eval $(call LAYOUT_TRIAL,regfile_128x64,0,fakeregfile_128x64,0))
$(eval $(call LAYOUT_TRIAL,regfile_128x64_strip,0,fakeregfile_128x64,1))
$(eval $(call LAYOUT_TRIAL,ram_256x256,1,fakeram7_256x256,0))
$(eval $(call LAYOUT_TRIAL,ram_256x32,2,fakeram7_256x32,0))
$(eval $(call LAYOUT_TRIAL,ram_128x64,3,fakeram7_128x64,0))
$(eval $(call LAYOUT_TRIAL,ram_2048x39,4,fakeram7_2048x39,0))

pnr-trials: $(addprefix pnr-trial-,$(TRIALS))

# Equivalence of the routed netlist and its RTL, macros compared at their pins,
# from the end of a reset held for two clocks. The synthesis folder gives the
# inner stages and the register copies that guide the proof.
LAYOUT_EQUIV := $(LAYOUT_BUILD)/equiv
LAYOUT_EQUIV_SYNTH := $(LAYOUT_BUILD)/equiv-synth
LAYOUT_EQUIV_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

equiv: $(LAYOUT_ROUTED)
	rm -rf $(LAYOUT_EQUIV)
	mkdir -p $(LAYOUT_EQUIV)
	$(call EQUIV_REF,rtl/hl_tdc.f,hl_tdc,$(LAYOUT_EQUIV)/ref.v,$(LAYOUT_PARAMS))
	$(call EQUIV_RUN,$(LAYOUT_EQUIV),hl_tdc,$(LAYOUT_EQUIV_LIBS),$(LAYOUT_EQUIV)/ref.v,$(LAYOUT_ROUTED),$(LAYOUT_SYNTH),rst_n,2)
	@echo "equiv: routed netlist equal to the RTL"

# The same check of the synthesized netlist
equiv-synth: $(LAYOUT_NETLIST)
	rm -rf $(LAYOUT_EQUIV_SYNTH)
	mkdir -p $(LAYOUT_EQUIV_SYNTH)
	$(call EQUIV_REF,rtl/hl_tdc.f,hl_tdc,$(LAYOUT_EQUIV_SYNTH)/ref.v,$(LAYOUT_PARAMS))
	$(call EQUIV_RUN,$(LAYOUT_EQUIV_SYNTH),hl_tdc,$(LAYOUT_EQUIV_LIBS),$(LAYOUT_EQUIV_SYNTH)/ref.v,$(LAYOUT_NETLIST),$(LAYOUT_SYNTH),rst_n,2)
	@echo "equiv-synth: synthesized netlist equal to the RTL"

# Top-level tests of the synthesized layout build, from unknown values, with
# the cell models of the platform and no checkers bound inside the block. Each
# test keeps its own checker: main and the histogram test load-back that of the
# top level, the calibration test accuracy-short its own. Every test on this
# list must stay within the layout build (two channels, histogram bank 0).
# GATE_TEST runs one test alone, by default with the top-level checker. The RTL
# of the same build runs beside the netlist on the same inputs, and every output
# and macro pin is compared on each clock. The compression test cmp-random logs
# the compression unit of that RTL twin for the model's replay, because the flat
# netlist has no unit to bind the logger to.
GATE_TESTS ?= $(or $(GATE_TEST),main load-back accuracy-short cmp-random)
GATE_BUILD := $(BUILD)/test/gate
GATE_CELL_MODELS := $(sort $(wildcard $(PLATFORM)/verilog/stdcell/*RVT*.v)) $(PLATFORM)/verilog/stdcell/empty.v
GATE_LIST := $(GATE_BUILD)/tb_hl_tdc_gate.f
GATE_BINDS := dv/bind/hl_cmp_checker.sv dv/top/hl_tdc_gate_cmp.sv

GATE_NAME_main := main
GATE_ARGS_main :=
GATE_CHECK_main := check_top.py
GATE_NAME_load-back := load_back
GATE_ARGS_load-back := +TIMEOUT=200000
GATE_CHECK_load-back := check_top.py
GATE_NAME_accuracy-short := accuracy
GATE_ARGS_accuracy-short := +SCALE=-1 +K=14 +M=6 +INTERVALS=300 +TIMEOUT=300000
GATE_CHECK_accuracy-short := check_cal.py
GATE_NAME_cmp-random := cmp-random
GATE_ARGS_cmp-random := +CMP_LOG +TIMEOUT=400000
GATE_CHECK_cmp-random := check_top.py

.PHONY: $(foreach test,$(GATE_TESTS),test-gate-$(test))

test-gate: $(foreach test,$(GATE_TESTS),test-gate-$(test))
	@echo "test-gate: $(GATE_TESTS) passed"

# The testbench list with the RTL top renamed, so that it can sit beside the netlist
$(GATE_LIST): $(LAYOUT_NETLIST) dv/top/tb_hl_tdc_gate.f dv/top/lockstep.py $(GATE_BINDS)
	mkdir -p $(GATE_BUILD)
	sed 's/^module hl_tdc #(/module hl_tdc_rtl #(/' rtl/hl_tdc.v > $(GATE_BUILD)/hl_tdc_rtl.v
	grep -q '^module hl_tdc_rtl' $(GATE_BUILD)/hl_tdc_rtl.v
	python3 dv/top/lockstep.py --netlist $(LAYOUT_NETLIST) --rtl-top hl_tdc_rtl \
		$(addprefix --parameter ,$(LAYOUT_PARAMS)) --output $(GATE_BUILD)/hl_tdc_lockstep.sv $(MACRO_MODELS)
	{ cat dv/top/tb_hl_tdc_gate.f; grep -v '^rtl/hl_tdc.v$$' rtl/hl_tdc.f; \
	  echo $(GATE_BUILD)/hl_tdc_rtl.v; echo $(GATE_BUILD)/hl_tdc_lockstep.sv; printf '%s\n' $(GATE_BINDS); } > $@

$(foreach test,$(GATE_TESTS),test-gate-$(test)): test-gate-%: $(GATE_LIST)
	@echo "test-gate: $* on the synthesized netlist, 2 channels, seed $(SEED)"
	rm -rf $(GATE_BUILD)/$*-$(SEED)
	mkdir -p $(GATE_BUILD)/$*-$(SEED)
	$(call SIM_RUN,$(GATE_LIST),tb_hl_tdc,$(SEED),$(LAYOUT_NETLIST) $(GATE_CELL_MODELS) $(SIM_GATE_OPTIONS) \
		-G CHANNELS=2 +TEST=$(or $(GATE_NAME_$*),$*) +SEED=$(SEED) +OUT=$(GATE_BUILD)/$*-$(SEED) +TARGET=test-gate-$* \
		$(GATE_ARGS_$*)) | tee $(GATE_BUILD)/$*-$(SEED)/sim.log
	grep -q '^known outputs: every control output known' $(GATE_BUILD)/$*-$(SEED)/sim.log
	grep -q '^lockstep: netlist equal to the RTL' $(GATE_BUILD)/$*-$(SEED)/sim.log
	python3 dv/top/$(or $(GATE_CHECK_$*),check_top.py) --channels 2 --simulator simulator $(GATE_BUILD)/$*-$(SEED)

# Tools
check-tools:
	@missing=0; \
	for tool in $(REQUIRED_TOOLS); do \
	  if command -v $$tool > /dev/null; then \
	    echo "found $$tool at $$(command -v $$tool)"; \
	  else \
	    echo "missing tool: $$tool is not on PATH" >&2; \
	    missing=1; \
	  fi; \
	done; \
	exit $$missing

versions:
	@$(TOOL_VERSIONS)
	@verilator --version
	@slang --version

clean:
	rm -rf $(BUILD)
