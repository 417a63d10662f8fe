# Pairing buffer bound: every time held in the start buffer or a stop buffer
# of a bank lies within a quarter of the low-bit compare span of the horizon
# (16 clocks here), so every buffered compare is exact. Three channels,
# buffers of two, 16-bit times with one clock as 16 LSB and compares over 10
# bits. Tags keep the two horizon rules, every channel may deliver a tag in
# every clock, and the start channel may also be a stop channel. Bounded at
# depth 32 from reset, with the horizon passing the wrap of the 16-bit time
# and of the compare bits.

[options]
timeout 1800
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang -I . --single-unit --top pair_harness -G FIRST_HORIZON=16'hfe80 hl_defs.vh hl_hst_defs.vh pair_sizes.vh hl_hst_fifo.v hl_hst_pair.v pair_harness.sv
prep -top pair_harness
memory_map
opt -fast

[files]
rtl/include/hl_defs.vh
rtl/include/hl_hst_defs.vh
dv/formal/pair/pair_sizes.vh
rtl/hl_hst_fifo.v
rtl/hl_hst_pair.v
dv/formal/pair/pair_harness.sv
