rtl/trn/pkg/ow_trn_pkg.sv
rtl/trn/if/ow_trn_cfg_if.sv
rtl/trn/if/ow_trn_read_if.sv
rtl/trn/if/ow_trn_code_if.sv
rtl/trn/if/ow_trn_applied_if.sv
rtl/trn/if/ow_trn_epoch_if.sv
rtl/trn/if/ow_trn_window_if.sv
rtl/trn/if/ow_trn_stat_if.sv
-f rtl/lib/lib.f
-f rtl/trn/track/track.f
rtl/checkers/ow_chk_handshake.sv
-f rtl/checkers/trn_track_chk.f
dv/tb/ow_trn_track_tb.sv
