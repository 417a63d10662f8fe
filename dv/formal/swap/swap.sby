# Table swap: no tag mixes old and new tables. Every lookup reads the version
# latched with its edge, and no table write lands in a version between the
# latch of an edge and its lookup, or while an edge of that version is inside
# hl_fin. The host write port, swaps, flushes, table soft resets and edges are
# free, with edges latched as capture latches them. The table RAMs return free data, so no
# table content is held and the unit runs at its full size.
#
# Each table RAM has one port. An entry counts as landed in the clock after
# it is taken, when lookups find it in the registers of the write side, and a
# reset sequence word in the clock it is written. The proof also shows that a
# lookup always has the port, that the write side never overwrites a waiting
# entry or word, and that nothing waits through the reset sequence.
#
# The proof task is unbounded, by PDR. The cover task reaches a held edge of the
# freed version, a write landing while the freed version drains, a held edge
# arriving while a table soft reset waits, and a reset sequence starting in the
# clock after the last edge left, within 120 steps of reset (the first sequence
# takes the first 96), to show that the assumptions leave those cases open.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 120
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I . --top swap_harness hl_ram_1p.v free_ram.v hl_fin_table.v hl_fin_linear.v hl_fin_time.v hl_fin.v swap_harness.sv
cover: read_slang -I . -D SWAP_COVER --top swap_harness hl_ram_1p.v free_ram.v hl_fin_table.v hl_fin_linear.v hl_fin_time.v hl_fin.v swap_harness.sv
prep -top swap_harness

[files]
rtl/include/hl_defs.vh
rtl/hl_ram_1p.v
dv/formal/swap/free_ram.v
rtl/hl_fin_table.v
rtl/hl_fin_linear.v
rtl/hl_fin_time.v
rtl/hl_fin.v
dv/unit/fin/hl_fin_instance.svh
dv/formal/swap/swap_harness.sv
