// =============================================================================
// waivers.vlt  Verilator lint waivers
// =============================================================================

`verilator_config

// The abort field only clashes with a C++ library name in Verilator's own
// model, which renames it. The RTL name matches the register specification.
lint_off -rule SYMRSVDWORD -file "*rtl/if/ow_seq_ctl_if.sv" -match "*'abort'*"
