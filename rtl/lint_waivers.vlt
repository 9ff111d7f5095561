// Lint waivers for the RTL

`verilator_config

// Each waiver is a lint_off line with its reason in a comment above it.
