// =============================================================================
// waivers.vlt
// Lint waivers for the shipped RTL
// =============================================================================

`verilator_config

// The shared formats name a field queue, as the specification does. The name
// only clashes with a C++ word inside the generated simulation model, where
// the name is changed.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/mrn_pkg.sv" -match "*queue*"

