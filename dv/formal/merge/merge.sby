# Merge order and exactly-once delivery with four channels and the rollover
# source. Each input is a four-entry queue whose pushes and watermarks keep
# the watermark contract. The proof is unbounded, by k-induction at depth 8
# from reset with the lemmas in the harness, so it holds at depth 24 and
# beyond. Times are a fixed base plus a free 6-bit offset. The wrap base sits
# 32 LSB below the wrap of the 58-bit time, so the window covers the wrap,
# the borrow between the compare halves and the rollover marker at time 0.
#
# The compare task proves both key compares of a node against the order of
# the specification for every pair of 58-bit times less than 2^57 LSB apart
# and every two sources. The compare holds no state, so one step is complete.

[tasks]
order_wrap tree
order_middle tree
delivery tree
compare

[options]
timeout 1800
tree: mode prove
tree: depth 8
compare: mode bmc
compare: depth 1

[engines]
smtbmc bitwuzla

[script]
order_wrap: read_slang -I . -D MERGE_ORDER --top merge_harness -G BASE=58'h3ffffffffffffe0 hl_mrg_node.v hl_mrg.v merge_harness.sv
order_middle: read_slang -I . -D MERGE_ORDER --top merge_harness -G BASE=58'h12345678abcdef0 hl_mrg_node.v hl_mrg.v merge_harness.sv
delivery: read_slang -I . -D MERGE_DELIVERY --top merge_harness -G BASE=58'h3ffffffffffffe0 hl_mrg_node.v hl_mrg.v merge_harness.sv
compare: read_slang -I . --top compare_harness hl_mrg_node.v compare_harness.sv
prep
memory_map
setundef -zero -init
opt -fast

[files]
rtl/include/hl_defs.vh
rtl/include/hl_sign.vh
rtl/hl_mrg_node.v
rtl/hl_mrg.v
dv/formal/merge/merge_harness.sv
dv/formal/merge/compare_harness.sv
