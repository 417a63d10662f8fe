# Merge order and exactly-once delivery with four channels and the rollover
# source. Each input is a four-entry queue whose pushes and watermarks keep
# the watermark contract. The proof is unbounded, by k-induction at depth 8
# from reset with the lemmas in the harness, so it holds at depth 24 and
# beyond. Times are a fixed base plus a free 6-bit offset. The wrap base sits
# 32 LSB below the wrap of the 58-bit time, so the window covers the wrap,
# the borrow between the compare halves and the rollover marker at time 0.

[tasks]
order_wrap
order_middle
delivery

[options]
timeout 1800
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
order_wrap: read_slang -I . -D MERGE_ORDER --top merge_harness -G BASE=58'h3ffffffffffffe0 hl_mrg_node.v hl_mrg.v merge_harness.sv
order_middle: read_slang -I . -D MERGE_ORDER --top merge_harness -G BASE=58'h12345678abcdef0 hl_mrg_node.v hl_mrg.v merge_harness.sv
delivery: read_slang -I . -D MERGE_DELIVERY --top merge_harness -G BASE=58'h3ffffffffffffe0 hl_mrg_node.v hl_mrg.v merge_harness.sv
prep -top merge_harness
memory_map
setundef -zero -init
opt -fast

[files]
rtl/include/hl_defs.vh
rtl/include/hl_sign.vh
rtl/hl_mrg_node.v
rtl/hl_mrg.v
dv/formal/merge/merge_harness.sv
