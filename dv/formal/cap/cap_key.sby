# Key order of the two edges of one sample: the held edge has the smaller
# order key, or the same key with the first edge rising. Full size, four lines
# of 192 taps. Unbounded proof by k-induction (the step closes at length 7),
# and covers that reach a held edge behind either polarity.

[tasks]
prove
reach

[options]
timeout 1800
prove: mode prove
reach: mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang -I . -D CAP_KEY_ORDER --top cap_harness hl_priority_encoder.v hl_cap_line.v hl_cap.v cap_harness.sv
prep -top cap_harness

[files]
rtl/include/hl_defs.vh
rtl/hl_priority_encoder.v
rtl/hl_cap_line.v
rtl/hl_cap.v
dv/unit/cap/hl_cap_instance.svh
dv/formal/cap/cap_harness.sv
