# Event buffer heads: a buffer built with REGISTERED_HEAD shows the same
# valid flags, head, next entry, last head, fill and drop as one built with
# the pending flag's multiplexer, for any pushes, pops and flushes after a
# reset. Depths 3, 8 and 16 (the pairing proof's buffers, the stop and step
# buffers, the start buffer), 4-bit entries. Unbounded proof by PDR.

[tasks]
depth3
depth8
depth16

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -I . --top head_harness -G DEPTH=3 hl_hst_fifo.v head_harness.sv
depth8: read_slang -I . --top head_harness -G DEPTH=8 hl_hst_fifo.v head_harness.sv
depth16: read_slang -I . --top head_harness -G DEPTH=16 hl_hst_fifo.v head_harness.sv
prep -top head_harness

[files]
rtl/hl_hst_fifo.v
dv/formal/head/head_harness.sv
