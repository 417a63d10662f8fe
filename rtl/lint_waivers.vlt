// Lint waivers

`verilator_config

// Give every waiver its reason in a comment above it, and match it to one file and signal.

// hl_chq takes the channel's enable for symmetry with the pipeline, but
// capture already counts window misses only while the channel is enabled.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hl_chq.v" -match "*'active_enable'*"

// CH_CTRL is passed whole. ENABLE is used by capture, bits 7:6 and 15:12 are reserved.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hl_chq.v" -match "*'pending_ctrl'*"
