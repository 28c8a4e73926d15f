// =============================================================================
// waivers.vlt  Verilator lint waivers
// =============================================================================

`verilator_config

// The abort field only clashes with a C++ library name in Verilator's own
// model, which renames it. The RTL name matches the register specification.
lint_off -rule SYMRSVDWORD -file "*rtl/if/ow_seq_ctl_if.sv" -match "*'abort'*"

// Mission-port instances of the AXI interface carry no user signals. The top
// level ties them to zero and ow_share never reads them there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_axi_if.sv" -match "*'awuser'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_axi_if.sv" -match "*'aruser'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_axi_if.sv" -match "*'wuser'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_axi_if.sv" -match "*'ruser'*"

// Configuration for the token bucket, the row bitmap, the classifier, the
// window drain and the firewall. Their logic is not built yet (see the known
// issues), so the registers are held but nothing reads them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_cfg_if.sv" -match "*'share'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_cfg_if.sv" -match "*'bitmap_rank'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_cfg_if.sv" -match "*'bitmap_row_first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_cfg_if.sv" -match "*'window_commit'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_fmap_ctl_if.sv" -match "*'classify'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_fwdec_if.sv" -match "*'rank'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ow_fwdec_if.sv" -match "*'row'*"

// Bound checkers start disarmed at time zero and arm at the first reset.
// The initial value belongs to the verification code only, never the design.
lint_off -rule PROCASSINIT -file "*rtl/checkers/*"
