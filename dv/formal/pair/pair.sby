# Pairing buffer bound: every time held in the start buffer or a stop buffer
# of a bank lies within a quarter of the low-bit compare span of the horizon
# (16 clocks here), so every buffered compare is exact. Two channels, the start
# channel (which may also be a stop channel) and one stop channel, buffers of
# three, 24-bit times and compares over 18 bits. Tags keep the two horizon
# rules, the order of each lane and the capture limit (each polarity of a lane
# at most once in three clocks). Each buffer is followed by a copy made from
# its pushes, drops and pops, which must agree with its head. Bounded at depth
# 24 from reset: the bound can first be passed in step 17, and the horizon
# passes the wrap of the 24-bit time and of the compare bits in step 16.

[options]
timeout 1800
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --single-unit --top pair_harness -G FIRST_HORIZON=24'hff0001 hl_defs.vh hl_hst_defs.vh pair_sizes.vh hl_hst_fifo.v hl_hst_pair.v pair_harness.sv
prep -top pair_harness
memory_map
opt -fast

[files]
rtl/include/hl_defs.vh
rtl/include/hl_hst_defs.vh
rtl/include/hl_sign.vh
dv/formal/pair/pair_sizes.vh
rtl/hl_hst_fifo.v
rtl/hl_hst_pair.v
dv/formal/pair/pair_harness.sv
