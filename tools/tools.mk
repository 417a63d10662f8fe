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
	$(if $(SIM_ERROR_LIMIT),--stop-after-errors $(SIM_ERROR_LIMIT)) $(4)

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
	SYNTH_STAGES='$(6)' \
	$(SYN) tools/synth.tcl 2>&1 | tee $(4)/synth.log

SYNTH_THREADS ?= $(shell nproc)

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

# The checker refuses inputs in its working folder, so they lie in in/ below
# it. Reads past the end of a vector are x in the reference (the reference's
# findings list them), so an x there may take any value in the netlist.
# Both designs are compared from the end of a reset held for the given clocks,
# because synthesis copies some registers without a reset, and the copies of
# one register may power up unlike until their first clock.
# $(call EQUIV_RUN,work folder,top,libraries,reset input,reset clocks)
EQUIV_RUN = cd $(1) && printf '%s\n' \
	"input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" \
	"  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(2)'" \
	"verilog_design2_top: '$(2)'" \
	"liberty_files: [$(subst $(space),$(comma) ,$(foreach library,$(3),'$(library)'))]" \
	"mode: replace" \
	"reset: {$(4): 0}" \
	"reset_cycles: $(5)" \
	"golden_x: dont_care" \
	"coarse_cells: true" \
	"clock: ['clk']" \
	"hints: ['in/stages']" \
	"budget_wall_s: $(EQUIV_BUDGET)" \
	"report_json: report.json" \
	"log_file: eqcheck.log" \
	> job.yaml && $(EQUIV) --config job.yaml

EQUIV_BUDGET ?= 3600
comma := ,
space := $(empty) $(empty)
