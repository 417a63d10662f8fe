# Histogram bins: each bin count equals its hits. The read-modify-write of
# one bank at 8 bins of 2 bits, so saturation is reached, on its counting RAM
# (two one-port copies in flip-flops and the live-value table), with hits on
# any bin in every clock, host reads, clears and soft resets free as the bank
# drives them. One watched bin, free but constant, carries a shadow count;
# every write of it and every read of it must match. The harness also states
# the copy, table and all-ones flag invariants that make the proof inductive.
# Unbounded proof by k-induction at depth 16, a few seconds.

[options]
timeout 1800
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -I . --top bin_harness hl_ram_1p.v hl_ram_count.v hl_hst_rmw.v bin_harness.sv
prep -top bin_harness

[files]
rtl/include/hl_hst_defs.vh
rtl/hl_ram_1p.v
rtl/hl_ram_count.v
rtl/hl_hst_rmw.v
dv/formal/bin/bin_harness.sv
