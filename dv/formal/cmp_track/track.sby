# Compression encoder, proved without bound by k-induction at depth 3 from
# reset. Reduced size: 10-bit times, short deltas below 4, long below 16,
# 2-bit stamps and blocks of four records. Clear, release, compress, the
# intake records, their sources and stamps are free, and two records come in
# one clock only as an overflow record and its flagged tag.
#
# The harness follows one record that the solver picks as it is taken. It
# proves that the record comes out exactly once, at its place in the order of
# the records taken since the last clear, and that it decodes to itself from
# the reference the host decoder holds at that point. Since any record can be
# the one picked, every record comes out once and in order. The proof task
# also shows that no more records come out than went in since the clear, that
# every record written is well formed at the reduced size, that the saved
# count is the tags written less their records, that the first tag of every
# block and the first after the mode is turned on are full, that the oldest
# stamp is the arrival of the oldest record inside, and that an idle
# encoder holds nothing. The invariants that close the induction are
# assertions on the encoder's held tags, queue entries, counts, anchor, record
# number and reference, and are proved with the rest.
#
# The cover task reaches, within depth 12, the followed record as the third
# entry of a triple, in a coded second record, as the second held tag and in a
# record written by a release, a coded record ahead of a watched rise, a
# watch met by a full tag, a coded record in a later block, a clear with two
# tags held, the followed record held first with a newer entry queued, and an
# idle encoder after the followed record has come out.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
timeout 3000

[engines]
smtbmc yices

[script]
prove: read_slang -I . --top track_harness hl_cmp_step.v hl_cmp.v track_decode.sv track_harness.sv
cover: read_slang -I . -D TRACK_COVER --top track_harness hl_cmp_step.v hl_cmp.v track_decode.sv track_harness.sv
prep -top track_harness

[files]
rtl/include/hl_defs.vh
rtl/hl_cmp_step.v
rtl/hl_cmp.v
dv/formal/cmp_track/track_decode.sv
dv/formal/cmp_track/track_harness.sv
