# Compression encoder at reduced time width (10 bits, short deltas below 4,
# long below 16) and blocks of four records, with clear, release, compress and
# the intake records free, except that two records in a clock are an overflow
# record and its flagged tag. The proof task shows, to depth 8, that every record
# taken comes out in order and decodes to itself, that the first tag of every
# block and after the mode is turned on is full, that no more records or tags
# come out than went in, and that an idle encoder has written every record it
# took. The cover task reaches a triple, an intake stall, a pair and a full tag
# in one clock, a pair written by a release, a special record
# in a block's first slot before a full tag, and a mode change with tags held,
# all within that depth.

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 8
timeout 3000

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . --top cmp_harness hl_cmp_step.v hl_cmp.v cmp_decode.sv cmp_harness.sv
cover: read_slang -I . -D CMP_COVER --top cmp_harness hl_cmp_step.v hl_cmp.v cmp_decode.sv cmp_harness.sv
prep -top cmp_harness

[files]
rtl/include/hl_defs.vh
rtl/hl_cmp_step.v
rtl/hl_cmp.v
dv/formal/cmp/cmp_decode.sv
dv/formal/cmp/cmp_harness.sv
