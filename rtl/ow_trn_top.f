rtl/trn/pkg/ow_trn_pkg.sv
rtl/trn/if/ow_trn_access_if.sv
rtl/trn/if/ow_trn_cfg_if.sv
rtl/trn/if/ow_trn_code_if.sv
rtl/trn/if/ow_trn_applied_if.sv
rtl/trn/if/ow_trn_drive_if.sv
rtl/trn/if/ow_trn_epoch_if.sv
rtl/trn/if/ow_trn_eye_if.sv
rtl/trn/if/ow_trn_master_if.sv
rtl/trn/if/ow_trn_op_if.sv
rtl/trn/if/ow_trn_own_if.sv
rtl/trn/if/ow_trn_read_if.sv
rtl/trn/if/ow_trn_record_if.sv
rtl/trn/if/ow_trn_run_if.sv
rtl/trn/if/ow_trn_stat_if.sv
rtl/trn/if/ow_trn_window_if.sv
-f rtl/lib/lib.f
-f rtl/trn/regs/regs.f
-f rtl/trn/seq/seq.f
-f rtl/trn/cmd/cmd.f
-f rtl/trn/dfi/dfi.f
-f rtl/trn/eye/eye.f
-f rtl/trn/track/track.f
-f rtl/trn/codes/codes.f
-f rtl/trn/top/top.f
