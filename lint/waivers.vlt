// =============================================================================
// waivers.vlt
// Lint waivers for the shipped RTL
// =============================================================================

`verilator_config

// The shared formats name a field queue, as the specification does. The name
// only clashes with a C++ word inside the generated simulation model, where
// the name is changed.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/mrn_pkg.sv" -match "*queue*"

// rel_recall is driven by the engines for the scheduler's recall of jobs from
// an offline engine. Remove this waiver once the scheduler reads it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mrn_eng_if.sv" -match "*rel_recall*"
