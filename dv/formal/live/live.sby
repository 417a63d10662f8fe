# Live-value table: the table always names the copy that holds a bin's last
# write, and every read returns that write. The counting RAM at 8 bins of 2
# bits, with reads, writes and clears free as the bank and the calibration
# histogram drive them, with and without the lookahead. One watched bin,
# free but constant, carries a shadow of its last write. Unbounded proof by
# PDR.

[tasks]
lookahead
direct

[options]
mode prove

[engines]
abc pdr

[script]
lookahead: read_slang -I . --top live_harness -G LOOKAHEAD=1 hl_ram_1p.v hl_ram_count.v live_harness.sv
direct: read_slang -I . --top live_harness -G LOOKAHEAD=0 hl_ram_1p.v hl_ram_count.v live_harness.sv
prep -top live_harness

[files]
rtl/hl_ram_1p.v
rtl/hl_ram_count.v
dv/formal/live/live_harness.sv
