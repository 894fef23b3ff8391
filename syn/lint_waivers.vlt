// ============================================================================
// lint_waivers.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Waivers name one rule, one file and the lines concerned, each with its reason.
// Inline lint_off comments in the RTL are preferred where the reason is local.

// Package constants
// The package declares every preset and the shared field positions, and each
// build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/elh_pkg.sv"

