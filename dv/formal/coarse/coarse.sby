# Coarse assignment proof. Every tag must equal the time equation.
# The proof is unbounded, by k-induction to depth 30. The base case covers
# 30 steps, in which a load of any value in the first cycle is followed by
# edges of samples 4 to 12, so the count of each checked edge can lie anywhere
# around the wrap at 2^46. The induction step closes at a length of 21.
# The register-file model is replaced by one that returns a free word on every
# read, so every table value is covered without holding any table state.

[options]
timeout 1800
mode prove
depth 30

[engines]
smtbmc yices

[script]
read_slang -I . --top coarse_harness hl_ram_1p.v free_ram.v hl_crs_counter.v hl_crs.v hl_fin_table.v hl_fin_linear.v hl_fin_time.v hl_fin.v coarse_harness.sv
prep -top coarse_harness

[files]
rtl/include/hl_defs.vh
rtl/hl_ram_1p.v
dv/formal/swap/free_ram.v
rtl/hl_crs_counter.v
rtl/hl_crs.v
rtl/hl_fin_table.v
rtl/hl_fin_linear.v
rtl/hl_fin_time.v
rtl/hl_fin.v
dv/unit/fin/hl_crs_instance.svh
dv/unit/fin/hl_fin_instance.svh
dv/formal/coarse/coarse_harness.sv
