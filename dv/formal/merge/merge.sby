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
#
# The queue tasks prove the first-in first-out storage of the channel queue
# and the record buffer: every entry leaves once and in order, the head always
# holds what a pop may take, and the port schedule of the bound checker. They
# are unbounded, by k-induction at depth 4 with the lemmas in the harness, and
# run the sizes in use: one lane with words of two (the queue at its proof
# size) and of four, and two lanes with four-entry words over eight records
# (the record buffer at its proof size) and sixteen. The cover task reaches,
# with two lanes, a RAM write, a full pop in the clock after a read, a held
# word moving to the head, a word completing while one is held, a read while a
# word is held, and a word completing in the clock its predecessor is written.

[tasks]
order_wrap tree
order_middle tree
delivery tree
compare
queue_small queue
queue_one queue
queue_buffer queue
queue_two queue
queue_cover

[options]
timeout 1800
tree: mode prove
tree: depth 8
compare: mode bmc
compare: depth 1
queue: mode prove
queue: depth 4
queue_cover: mode cover
queue_cover: depth 24

[engines]
tree: smtbmc bitwuzla
compare: smtbmc bitwuzla
queue: smtbmc yices
queue_cover: smtbmc yices

[script]
order_wrap: read_slang -I . -D MERGE_ORDER --top merge_harness -G BASE=58'h3ffffffffffffe0 hl_mrg_node.v hl_mrg.v merge_harness.sv
order_middle: read_slang -I . -D MERGE_ORDER --top merge_harness -G BASE=58'h12345678abcdef0 hl_mrg_node.v hl_mrg.v merge_harness.sv
delivery: read_slang -I . -D MERGE_DELIVERY --top merge_harness -G BASE=58'h3ffffffffffffe0 hl_mrg_node.v hl_mrg.v merge_harness.sv
compare: read_slang -I . --top compare_harness hl_mrg_node.v compare_harness.sv
queue_small: read_slang --top fifo_harness -G DEPTH=4 -G GATHER=2 -G LANES=1 hl_ram_1p.v hl_ram_fifo.v fifo_harness.sv
queue_one: read_slang --top fifo_harness -G DEPTH=16 -G GATHER=4 -G LANES=1 hl_ram_1p.v hl_ram_fifo.v fifo_harness.sv
queue_buffer: read_slang --top fifo_harness -G DEPTH=8 -G GATHER=4 -G LANES=2 hl_ram_1p.v hl_ram_fifo.v fifo_harness.sv
queue_two: read_slang --top fifo_harness -G DEPTH=16 -G GATHER=4 -G LANES=2 hl_ram_1p.v hl_ram_fifo.v fifo_harness.sv
queue_cover: read_slang -D FIFO_COVER --top fifo_harness -G DEPTH=16 -G GATHER=4 -G LANES=2 hl_ram_1p.v hl_ram_fifo.v fifo_harness.sv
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
rtl/hl_ram_1p.v
rtl/hl_ram_fifo.v
dv/formal/merge/fifo_harness.sv
