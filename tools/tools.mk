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
# $(call SYNTH,file list,top,constraints,output folder[,parameters as NAME=VALUE])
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
	$(SYN) tools/synth.tcl 2>&1 | tee $(4)/synth.log

SYNTH_THREADS ?= $(shell nproc)

# Versions
TOOL_VERSIONS = $(SIM) --version; $(SYN) --version; $(PNR) -version; $(EQUIV) --version
