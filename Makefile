# Handloom-TDC build

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

BUILD := build
SEED ?= 1

# ASAP7 macros and their simulation models
PLATFORM := $(FLOW_HOME)/platforms/asap7
MACRO_CELLS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MACRO_MODELS := $(foreach cell,$(MACRO_CELLS),dv/models/$(cell).v)

# Slow-corner libraries for synthesis
SYNTH_CELL_LIBS := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,$(PLATFORM)/lib/NLDM/asap7sc7p5t_$(group))
SYNTH_MACRO_LIBS := $(foreach cell,$(MACRO_CELLS),$(PLATFORM)/lib/NLDM/$(cell).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Registers that drive the write pins of a whole bank of RAM macros, the
# horizons that every measurement context and histogram bank reads, and the
# pending pops and start counts that pick the outputs of the histogram event
# buffers get copies
SYNTH_COPIES := *u_rmw.write_* *u_msr.horizon_4_reg* *u_hst.horizon_2_reg* *fifo.pending_reg* \
	*u_start_fifo.valid_reg*

REQUIRED_TOOLS := verilator slang sby yosys-abc python3 gcc shuf

include tools/tools.mk
include $(wildcard dv/*.mk dv/*/*.mk dv/*/*/*.mk)

.PHONY: all check check-top check-top-verilator check-unit check-static lint lint-full lint-no-hst lint-no-wnd test elab synth check-tools versions clean

all: lint test elab

# Everything CI runs: the top-level tests under each simulator, the unit tests
# and the static checks with the proofs and mutants run side by side
check:
	$(MAKE) --no-print-directory -j 4 check-top check-top-verilator check-unit check-static

# Each group starts its own makes without the job server of this one, so the
# Verilator builds inside the tests keep their own parallel jobs. The test
# groups run two tests at a time, and the Verilator group, which runs longest,
# three.
CHECK_TEST_JOBS ?= 2
CHECK_VERILATOR_JOBS ?= 3

check-top:
	MAKEFLAGS= TEST_JOBS=$(CHECK_TEST_JOBS) dv/run_tests.sh dv/testlist.txt top

check-top-verilator:
	MAKEFLAGS= $(MAKE) --no-print-directory build-top-verilator
	MAKEFLAGS= TEST_JOBS=$(CHECK_VERILATOR_JOBS) dv/run_tests.sh dv/testlist.txt top-verilator

check-unit:
	MAKEFLAGS= TEST_JOBS=$(CHECK_TEST_JOBS) dv/run_tests.sh dv/testlist.txt unit

check-static:
	MAKEFLAGS= $(MAKE) --no-print-directory lint elab
	MAKEFLAGS= $(MAKE) --no-print-directory -j 4 formal
	MAKEFLAGS= $(MAKE) --no-print-directory mutants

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
VERILATOR_JOBS ?= $(shell nproc)
VERILATOR_BUILD = verilator --binary --timing --timescale 1ns/1ps --x-assign unique --x-initial unique \
	-Wno-fatal -j $(VERILATOR_JOBS) --top-module $(2) -f $(1) -Mdir $(3) -o $(2) $(4) > $(3).build.log 2>&1 \
	|| { tail -n 40 $(3).build.log; exit 1; }

# Run a Verilator build with its seed and a random start state
# $(call VERILATOR_EXEC,build folder,top)
VERILATOR_EXEC = $(1)/$(2) +verilator+seed+$(SEED) +verilator+rand+reset+2

# Build and run in one step
# $(call VERILATOR_RUN,file list,top,build folder[,more options])
VERILATOR_RUN = $(call VERILATOR_BUILD,$(1),$(2),$(3),$(4)); $(call VERILATOR_EXEC,$(3),$(2))

# Options for the builds of the whole block. The capture line is built once
# as its own block for its 64 instances, and the modules stay apart, so the
# C++ stays small enough to compile in minutes. The testbench's initial block
# takes every test task inline and becomes one very large function, so its
# class is compiled without optimization, and without the precompiled header,
# which is only valid for the optimized flags.
# $(call VERILATOR_TOP_OPTIONS,top)
VERILATOR_TOP_OPTIONS = --hierarchical -fno-inline dv/verilator_top.vlt \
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

synth:
	$(call SYNTH,$(SYNTH_FILES),$(SYNTH_TOP),syn/hl_tdc.sdc,$(BUILD)/synth,$(SYNTH_PARAMS))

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
