# Capture output order: the held edge never meets a new edge and follows the
# first edge of its sample, a token never sits beside a held edge, and no edge
# or token leaves within six clocks of busy being low, and a live sample in the
# tap stage is busy and enabled. Unbounded proof by PDR.

[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top cap_harness hl_priority_encoder.v hl_cap_line.v hl_cap.v cap_harness.sv
prep -top cap_harness

[files]
rtl/include/hl_defs.vh
rtl/hl_priority_encoder.v
rtl/hl_cap_line.v
rtl/hl_cap.v
dv/unit/cap/hl_cap_instance.svh
dv/formal/cap/cap_harness.sv
