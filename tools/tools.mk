# Team tool commands

# Tools on PATH
SIM := poppy
SYN := gatesyn
PNR := laypnr
EQUIV := eqcheck

REQUIRED_TOOLS += $(SIM) $(SYN)

# Simulation. With SIM_ERROR_LIMIT set, a run ends at that error, so that a test
# that fails on every clock stops early (the mutant runs set it).
# $(call SIM_RUN,file list,top,seed[,more options])
SIM_RUN = $(SIM) sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) \
	--threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
	$(if $(SIM_ERROR_LIMIT),--stop-after-errors $(SIM_ERROR_LIMIT)) $(4)

# Each run simulates and builds on one thread. The check runs several runs side
# by side, and the simulator's own build threads took about a third more CPU
# time on the calibration smoke test (18 against 13 CPU-s) for no shorter run.
SIM_THREADS ?= 1

# Start one module from random two-state values, for SIM_RUN's fourth argument
# $(call SIM_TWO_STATE,seed,module)
SIM_TWO_STATE = --two-state=random:$(1) --two-state-module $(2)

# Elaboration check
# Macro models are read as trusted declarations only, so every macro stays a black box.
# $(call ELAB,file list,top[,parameters as NAME=VALUE])
ELAB = $(SYN) lint --top $(2) --rules chip --no-latches \
	$(foreach model,$(MACRO_MODELS),--ours $(model)) \
	$(foreach cell,$(MACRO_CELLS),--blackbox $(cell)) \
	$(foreach parameter,$(3),-G $(parameter)) \
	-f $(1)

# Synthesis
# The first Liberty file sets the units, so the ASAP7 cells come before the macros (ps, not ns).
# $(call SYNTH,file list,top,constraints,output folder[,parameters as NAME=VALUE[,stages folder]])
SYNTH = mkdir -p $(4) && \
	SYNTH_FILES='$(1)' \
	SYNTH_TOP='$(2)' \
	SYNTH_SDC='$(3)' \
	SYNTH_OUT='$(4)' \
	SYNTH_PARAMS='$(5)' \
	SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	SYNTH_THREADS='$(SYNTH_THREADS)' \
	SYNTH_COPIES='$(SYNTH_COPIES)' \
	SYNTH_MAX_FANOUT='$(SYNTH_MAX_FANOUT)' \
	SYNTH_STAGES='$(6)' \
	$(SYN) tools/synth.tcl 2>&1 | tee $(4)/synth.log

SYNTH_THREADS ?= $(shell nproc)

# Judge the reports of a synthesis folder against a limit: worst ideal slack
# in ps, most endpoints failing the ideal timing, and the least slack in ps of
# every estimated path. Paths under the mark of SYNTH_MARK (60 ps) are listed.
# $(call SYNTH_CHECK,output folder,build name,ideal slack,failing endpoints,estimated slack)
SYNTH_CHECK = python3 tools/check_synth.py $(1) --name '$(2)' --ideal $(3) --failing $(4) --estimate $(5) \
	--mark $(or $(SYNTH_MARK),60)

# Versions
TOOL_VERSIONS = $(SIM) --version; $(SYN) --version; $(PNR) -version; $(EQUIV) --version

# Gate-level simulation from unknown values, timing checks and paths off
SIM_GATE_OPTIONS = -nospecify

# Place and route under OpenROAD-flow-scripts, with the router as its OpenROAD
# $(call PNR_FLOW,config,work folder,netlist,flow targets)
PNR_FLOW = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
	OPENROAD_EXE=$(shell command -v $(PNR)) SYNTH_NETLIST_FILES=$(abspath $(3)) \
	NUM_CORES=$(PNR_CORES) $(4)

PNR_CORES ?= 4

# Equivalence
# The reference is the RTL in word-level cells, with every macro a black box.
# $(call EQUIV_REF,file list,top,output file[,parameters as NAME=VALUE])
EQUIV_REF = $(SYN) ref --top $(2) \
	$(foreach cell,$(MACRO_CELLS),--blackbox $(cell)) \
	$(foreach parameter,$(4),-G $(parameter)) \
	--findings $(3).findings -o $(3) -f $(1) $(MACRO_MODELS)

# One job of the checker. It refuses inputs in its working folder and paths
# through symbolic links, so each job has a folder of its own with its inputs
# copied to in/ below it. The macros are read as cells of their Liberty files,
# not as black boxes of the reference, because the inner stages of synthesis
# that guide the search name them too and are refused where they are undefined.
# Cells without a function are compared at their pins.
# $(call EQUIV_JOB,folder,golden,candidate,top,libraries,further lines)
EQUIV_JOB = cd $(1) && printf '%s\n' \
	"input_paths: ['in/$(2)', 'in/$(3)']" \
	"verilog_design1_top: '$(4)'" \
	"verilog_design2_top: '$(4)'" \
	"liberty_files: [$(subst $(space),$(comma) ,$(foreach library,$(5),'$(library)'))]" \
	"clock: ['clk']" \
	$(6) \
	"budget_wall_s: $(EQUIV_BUDGET)" \
	"report_json: report.json" \
	"log_file: eqcheck.log" \
	> job.yaml && EQCHECK_SEARCH_S=$(EQUIV_SEARCH) $(EQUIV) --config job.yaml

# Equivalence of a netlist and the reference, from the end of a reset held for
# the given clocks, in two steps where synthesis copied registers:
#  - rtl: the reference against the netlist without the copies (copies/single.v
#    of the hints), guided by the inner stages. Every power-up of that netlist
#    must act as one of the reference. An x of the reference (the reads past
#    the end of a vector that its findings list) may take any value.
#  - copies: the given netlist against the one without copies, with the hints
#    of copies/alike. Every power-up of the netlist without copies must act as
#    one of the given netlist, which proves the two equal where each copy
#    powers up like its source.
# The job that compares both from the reset (mode: reset, with copies/hints.lec)
# found no relation between the registers even on one histogram bank, so it is
# not used. Without copies the first step checks the given netlist and the
# second is left out. Only exit 0 of each step passes.
# $(call EQUIV_RUN,work folder,top,libraries,reference,netlist,synthesis folder,reset input,reset clocks)
EQUIV_RUN = set -e; \
	rm -rf $(1)/rtl $(1)/copies; \
	mkdir -p $(1)/rtl/in; \
	cp $(4) $(1)/rtl/in/ref.v; \
	cp -r $(6)/stages $(1)/rtl/in/stages; \
	if [ -f $(6)/hints/copies/single.v ]; then \
	  cp $(6)/hints/copies/single.v $(1)/rtl/in/net.v; \
	  mkdir -p $(1)/copies/in; \
	  cp $(5) $(1)/copies/in/net.v; \
	  cp $(6)/hints/copies/single.v $(1)/copies/in/single.v; \
	  cp -r $(6)/hints/copies/alike $(1)/copies/in/hints; \
	else \
	  cp $(5) $(1)/rtl/in/net.v; \
	fi; \
	echo "equivalence: reference against the netlist without register copies"; \
	( $(call EQUIV_JOB,$(1)/rtl,ref.v,net.v,$(2),$(3),"mode: replace" "reset: {$(7): 0}" "reset_cycles: $(8)" \
		"golden_x: dont_care" "coarse_cells: true" "hints: ['in/stages']") ); \
	if [ -d $(1)/copies ]; then \
	  echo "equivalence: netlist against the one without register copies"; \
	  ( $(call EQUIV_JOB,$(1)/copies,net.v,single.v,$(2),$(3),"mode: replace" "reset: {$(7): 0}" "reset_cycles: $(8)" \
		"hints: ['in/hints']") ); \
	fi

EQUIV_BUDGET ?= 3600

# The search's own share of the budget in seconds. With its default of about
# 660 s the stage ladder of the layout build was dropped on a loaded machine
# ("ladder left out: it passed its share of time, memory or disk") and the
# run could not close without it. The ladder needs about 11 GB there.
EQUIV_SEARCH ?= 3000
comma := ,
space := $(empty) $(empty)
