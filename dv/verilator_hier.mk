# Verilator hierarchical build, read through MAKEFILES

# Verilator's makefile gives each hierarchical block's Verilator run two targets
# in one rule, so a parallel make can start the run twice, and the block's C++
# can then compile while the second run rewrites its headers. Making the
# prerequisites of hier_build one after the other runs it once. The C++ of the
# blocks and of the model still compiles in parallel in their own makes.
.NOTPARALLEL: hier_build
