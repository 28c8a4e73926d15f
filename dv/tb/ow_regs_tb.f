rtl/pkg/ow_pkg.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_prog_if.sv
rtl/if/ow_seq_ctl_if.sv
rtl/if/ow_share_ctl_if.sv
rtl/if/ow_fmap_ctl_if.sv
-f rtl/regs/regs.f
rtl/checkers/ow_chk_handshake.sv
-f rtl/checkers/regs_chk.f
dv/tb/ow_regs_tb.sv
