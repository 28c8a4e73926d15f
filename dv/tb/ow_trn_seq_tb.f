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
-f dv/models/macros.f
-f rtl/trn/seq/seq.f
rtl/trn/codes/ow_trn_codes_store.sv
rtl/checkers/ow_chk_handshake.sv
-f rtl/checkers/trn_seq_chk.f
dv/tb/ow_trn_seq_tb.sv
