// Lint waivers

`verilator_config

// Give every waiver its reason in a comment above it, and match it to one file and signal.
